Verification
============

Every test is a line of a ``tests.txt`` file under ``dv/``: its name, the
file list of its testbench, the top module and its plusargs, with a fixed
seed. ``dv/run_tests.py`` builds each testbench once with Verilator and runs
every test of it. A test passes when the simulator exits cleanly and its last
line is ``TEST PASSED``. Assertions are on in every build, and the bound
checkers in ``dv/checkers/`` carry the concurrent assertions and the cover
points below. A test that fails for a known reason is listed in
``dv/known_failures.txt`` with that reason. It is still run, and it fails the
run again if it stops failing in that way (time-out or build failure).

The runner limits each test to 900 CPU seconds (``--timeout``) and stops a
run that has taken twenty times that in wall-clock time. The CPU limit does
not move with the load of the machine, and the testbenches have their own
cycle watchdogs, so the limit only catches a simulator that never ends. A
time-out fails the test, and it never kills a mutant. For example the mutant
that stops the slice's verdict queue (M019) is caught by the cycle watchdog
of ``engine_slice_smoke`` after 400,000 cycles and 65 CPU seconds, which took
222 s of wall-clock time under a load of about 30 on 8 cores.

Checks
------

``make ci`` runs these targets side by side:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - Check
   * - ``lint``
     - Verilator ``-Wall`` and slang on each shipped build, all side by side,
       each into its own log under ``build/lint/``.
   * - ``elab``
     - The whole design read by synthesis, with no latch, loop, undriven or
       multiply driven net.
   * - ``test``
     - Every registered test, the reference model's own tests, and the
       mutants of ``dv/mutants/mutants.csv``.
   * - ``coverage-report``
     - Line and branch coverage of ``rtl/`` and the cover points, from the
       data that ``test`` wrote.

Each line of the log starts with the name of its target, and the runner
prints each failure when it happens. The last lines of ``make ci`` give one
verdict a target, with the failure lines of each target that failed. They
are also kept in ``build/ci/verdicts.txt``, and each target's own output in
``build/ci/``. The test runner closes with ``tests: N passed, N failed, N
known failures`` and, in CI, the totals of the mutants.

The ``test`` target fails on any failed test or generator, any mutant verdict
other than killed, proved, waived or open, and a mutant table with more than two
waived rows. ``coverage-report`` fails as described under Coverage.

Order of the work
-----------------

``dv/run_tests.py`` keeps ``JOBS`` processes busy. Each build is two jobs:
Verilator, which runs on one core and holds one slot, and then the C++
compiler, which holds up to ``BUILD_JOBS`` slots. Tests and mutants run one a
slot, each after its own build. Whatever may start next, the job at the head
of the longest remaining chain goes first, where a build counts its own time
and that of its longest test or mutant. The times come from
``dv/run_times.txt``, so the builds of the ten-slice and two-slice tops
start first, also on two cores, and the short unit builds and tests fill
the other slots.

The two generators of test inputs run beside the first builds. ``make``
names the file lists whose tests read each one's output
(``--generate SCRIPT=LIST,LIST``). Only those tests wait for it, and a
generator whose lists have no test in the run is not started, so for
example ``make test TEST_FILTER='^flow_'`` writes no slice or top-level
case.

``dv/run_times.txt`` holds the wall-clock seconds of every build, Verilator
and compiler job, test and mutant, each under the description of the run
that measured it. ``--save-times FILE`` replaces the lines of the jobs that
ran and keeps the others, so a partial run can bring part of the table up to
date. ``--times-from-log LOG`` with ``--save-times`` takes the times from
the output of an earlier run instead, which is how the table got the
figures of the CI run of commit 9d3fdd4 (run with ``--coverage -j 8
--build-jobs 4``, so the build names match a CI run). ``dv/run_tests.py --estimate`` runs nothing and plays the same order
with those times, printing the seconds the run would take and the chain of
jobs that ends last. For example the test target of CI is estimated with::

    python3 dv/run_tests.py --estimate -j 8 --build-jobs 4 --coverage --mutants \
        --generate dv/unit/slice/gen_slice.py=dv/unit/slice/slice.f \
        --generate dv/tests/gen/gen_rate_cases.py=dv/tb/tb_top.f,dv/tb/tb_top_small.f

A job that the table does not list counts as its longest sibling on the same
build, or a minute, and a build given as a whole is taken as one tenth
Verilator and nine tenths compiler. The estimate is only as good as the
table, whose times change with the load of the machine.

The ten-slice top is the largest build. The slice has no parameters, so
Verilator keeps it one module for all ten instances even though the file
list asks for inlining, and writes and compiles its C++ once. The build
came to 254 MB of C++ from Verilator, where it had been 649 MB while each
slice instance had a parameter of its own and so was a module of its own.
On 8 cores under a load of 7 to 14 it took 215 CPU seconds in Verilator and
831 in the compiler (660 s of wall-clock time with two compile jobs), and
``top_imix_8_latency`` then ran in 97 CPU seconds. Marking the slice
``no_inline`` changed nothing (838 CPU seconds in the compiler), so the list
has no such mark.

A hierarchical build (``--hierarchical`` with the slice as a
``hier_block``) was tried as well and does not build. Verilator verilates
the slice on its own and then the top against a stand-in of the slice that
has its ports alone, and the slice checker's ``bind`` is applied to that
stand-in too, whose internal signals it cannot find. Both verilations read
the same file list, so the bind cannot be kept out of the second one.

The unit builds whose compile takes longer than their tests, such as the
engine testbench, keep the compiler's default optimization (``-Os``). On
``dv/unit/engine/engine.f``, built as a mutant's base on one core, the
compiler took 371 CPU seconds at the default, 405 at ``-O1`` and 380 at
``-O0``, and ``engine_smoke`` ran in 27, 27 and 121 CPU seconds. The loads
differed a little between these builds, so ``-O1`` showed no gain.

Lint reads the full-size top and the ``make pnr`` top, because their sizes
give different width warnings, and each Verilator and slang run goes side by
side with the others. The full-size top took 132 CPU seconds in Verilator,
against 144 while each slice had its own parameter. The 602 s of the CI log
came from the load of the other targets.

Mutants
-------

The rows of ``dv/mutants/mutants.csv`` are deliberate test bugs. Each names a
line of ``rtl/``, its replacement and the test that should catch it, on the
smallest build that holds the line and a test that kills it. In CI
the test runner runs every row of the units listed in
``dv/mutants/enabled.txt`` (``make test TEST_MUTANTS=1``), and ``make
mutants`` runs them alone, with ``MUTANT_IDS`` for a subset.

A mutant never touches the tree. Its line is changed in a copy of ``rtl/``
and ``dv/`` under ``build/mutants/<id>/``. The copy is verilated with the
options of its test's build, and the C++ files that come out the same as in
that build keep the build's objects, so the compiler runs only on the files
the mutant changes, and then links. In CI the builds are the coverage
builds, so one build serves the coverage runs, the plain test verdicts and
the mutants. Those builds keep the C++ of each module in files of their own,
because a joined file would be compiled again whole.

Note that every C++ file of a build includes its precompiled header, and
that header includes the header of every module, so a mutant that changes
a module's header has the whole model compiled again. We tried keeping the
base build's header where the mutant's only lost lines, and building the
mutants' base builds without Verilator's DFG optimizer so that a change
stays in its own module's files. On the merged RTL those builds let the
loader mutant M039 survive ``tribica_lookup``, which kills it in a plain
build of a copy and again once both were taken out, so neither is used.

A mutant whose header changes costs about a whole build of its
testbench, so each row names a test on the smallest build that kills it.
The loader mutant M039 runs on ``tribica_lookup``, where it was built and killed in 98 s, against 604 s on
``engine_smoke`` in ``dv/run_times.txt``. M019 and M022 were also tried on
the single-slice testbench (``dv/unit/slice``). Both recompiled all of its
535 files there. M022 was killed in 593 s against 608 s on
``engine_smoke``, and the run of M019 was stopped after 6 CPU minutes
without a verdict, because the slice testbench's watchdog waits 3,000,000
cycles. So both stay on the engine testbench.

The mutant's test then runs from the tree and ends at the first line that
the testbenches print only on their way to failing: a Verilator ``%Error``
or ``%Fatal`` line, or a scoreboard's ``ERROR`` or ``FAIL:`` line. The
verdicts are:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Verdict
     - Meaning
   * - killed
     - The test failed with the mutant and passes without it. A failure line,
       a failed assertion and the testbench's cycle watchdog all count.
   * - proved
     - The test passed, the row's status starts with ``proved:``, and the
       row's equivalence proof, which the runner starts at once, passed.
   * - waived
     - The test passed, and the row's status starts with ``waived:`` and
       gives the reason. At most two rows may be waived.
   * - open
     - The test passed, and the row's status starts with ``open:`` with its
       reason. The row stands in the README's known issues.
   * - survived
     - The test passed and the row is neither waived nor open, or it is
       marked proved and its proof failed or timed out. This fails CI.
   * - does not build, timed out, line gone, no verdict
     - The copy did not build, the test reached its CPU limit, the line no
       longer holds the old text, or the test does not pass without the
       mutant. Each fails CI and none is a kill.

A survivor that may be equivalent can be proved so with eqy, for the units
that ``dv/mutants/prove_equivalent.py`` has a setup for (the verdict unit,
the engine's chain lane and the table manager). For example ``python3
dv/mutants/prove_equivalent.py M034`` copies the files it needs twice under
``build/mutants/equivalence/``, applies the row to one copy and compares
both from reset. Nets of the same name are matched and cut the designs into
parts, except the packet framing flags, the tags they capture and the sums
that read them, which are proved together as one sequential circuit with
pdr. A register that the RTL leaves
without reset is unknown at the start, and the mutant must agree wherever
the RTL's value is known.

Every setup runs at reduced sizes, the same in both copies, chosen so that
the mutated line, the logic that feeds it and the logic that reads it are
all still there. The sizes are kept small because a proof runs in the
runner's slot of its mutant and holds up the rest of the test target:

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Setup
     - Sizes (full size)
     - Why the proved rows keep their line
   * - Verdict unit
     - 8 events a cycle (92) in groups of 2 (8), 4 recorded events (16),
       4 port ranges (32). The tree has 4 leaves and 2 levels (16 and 4).
     - The framing logic of M034 has one flop a tree level. With two levels
       the reset of the first level's flop still reaches the second level's
       flop, the tag it captures and the root, as with four.
   * - Chain lane
     - State lists of 2 entries (8), suffix lists of 2 (4)
     - The loop of M018 keeps its compare with the state count, and the
       state list's events stay the last of the lane's events, so the extra
       pass writes past the end at any list size. Lists of one entry do not
       elaborate, since the list memory then has no bank select.
   * - Table manager
     - 2 hashed detectors (8), 4 port ranges (32)
     - The reset loop of M026 is in the epoch state, which keeps its 2
       epochs and 16-bit generations. The load that sets that state still
       walks every kind of segment, and only the seed and port range
       registers and the list of segments shrink.

The verdict setup has one more limit. ``dv/mutants/mgd_verdict_framed.sv``
wraps the unit so that a scan cycle opens a packet exactly when none is
open, as the scan feeder sends them and the bound checker asserts, so the
proof holds for legal framing only.

The chain lane keeps its TriBiCa lookups, list memories, delay lines and
chain step as black boxes, the same in both copies, so the proof covers the
lane's own logic from their outputs to the lane's events. Its event
registers are arrays read at fixed places, which the two copies list in
different orders, so both copies turn them into plain registers first. The
table manager instantiates no other module and is compared whole. Each
setup was also run at the sizes above on a fault that changes the outputs,
and failed as it should: the table manager's on M033 (``first_write`` with
``||``), the chain lane's on a state list event compared with ``<=``
against the list's count, and the verdict unit's on a framing flop that
takes the level's last flag in place of its first.

A row that the proof closes gets a status starting with ``proved:``, which
names the make target of the proof (``make mutant-proofs``, which proves
every such row, or those of ``MUTANT_IDS``) and the sizes it runs at. The
mutant runner counts such a row only when its proof passes in the same run.
When the mutant survives its test, the runner runs
``dv/mutants/prove_equivalent.py`` on the row straight away, in the slot of
the mutant, and the verdict is proved or survived by the proof's result. A
row that only named its target would keep counting after a change to the
unit had broken the proof, and nobody would notice until the target was run
again by hand. The price is the proof's run time in every run that includes
the row. Three rows are proved, and their proofs run only in the ``test``
target as part of their mutants (``make mutant-proofs`` runs them alone).
Each proof was timed with ``time`` on one core of the shared machine
(``taskset -c 7 python3 dv/mutants/prove_equivalent.py ID``), once at the
sizes above and once at the sizes before them, and each passed both times:

.. list-table::
   :header-rows: 1
   :widths: 12 22 40 26

   * - Row
     - Partitions (earlier)
     - Earlier sizes, wall-clock (CPU) seconds
     - Sizes above
   * - M034
     - 163 (361)
     - 653 s (401 s), 20 events a cycle and a tree of 16 leaves
     - 92 s (65 s)
   * - M026
     - 78 (78)
     - 421 s (333 s) at full size, 360 s of it in the partition of the
       hashing seeds
     - 43 s (27 s)
   * - M018
     - 79 (103)
     - 33 s (33 s) at full size
     - 24 s (18 s)

New rows come from ``dv/mutants/draw.py``, which draws lines at random with
``shuf`` from the fixed source ``dv/mutants/seed.txt`` and appends one row a
line. ``--file`` limits the draw to files of the unit, ``--match`` to lines
whose code matches a pattern, and ``--dry-run`` prints the rows without
writing them. Half the rows are control logic unless ``--control`` says
otherwise. For example four rows of the table sweep and two of the
dispatcher's fate table::

    python3 dv/mutants/draw.py flow --file mgd_flow_sweep.sv --count 4 --test flow_sweep_free
    python3 dv/mutants/draw.py dispatch --file mgd_dispatcher.sv --match fate --count 2 \
        --test dispatch_random

A row stays in the table as long as its logic is in the design. When its
line moves, the row follows it, and when the line is rewritten or its job
goes to another line, the row keeps its ID and fault and moves to the line
that now does the job, with a status that names it. Ten rows came back
this way. Nine had left with changed lines, and M026 had left because it
did not build, which it now does on its moved line:

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Row
     - Line it was drawn on
     - Line that took over
   * - M002
     - the parser's ready flop, set from the credit count
     - the same flop, whose condition now also reads ``capture_start``
   * - M010
     - the ready test of the dispatcher's compare tree
     - the ready mask of the registered pair order
       (``mgd_dispatch_select``)
   * - M011, M012
     - two counter pulses of ``mgd_dispatcher``
     - the same pulses in ``mgd_dispatch_policy``
   * - M014
     - the release scheduler's verdict count, since removed
     - the verdict count at completion (``mgd_completion``)
   * - M018
     - the loop over the chain lane's pair slots, which made the whole-chunk
       events from the new state
     - the loop over the state list, which makes those events from the
       output detector's list (``mgd_chain_lane``)
   * - M026
     - the reset loop of the table manager's per-epoch generations
     - the same loop, moved
   * - M030
     - the reset of the register block's profile minimum
     - the reset of each leaf's minimum
   * - M043
     - the flow tracker's room check that let a lookup go back into the
       rematch queue
     - the pick of a free return slot, on which admission now waits
       (``mgd_flow_returns``)
   * - M051
     - the sum of the TCP sequence end and the SYN in C1's case table
     - the register that takes that sum on the way into C1

M018 and M026 survive their tests and are proved equivalent, since the
extra loop pass writes past the end of an array, which is ignored. The
others are killed. Five rows that once did not build were tried again on
the lines that now do their jobs, and still do not. They left the table,
and its header says why. M012 and M037 follow the pulses of unscanned forwards (overload and no
image) from the scan policy to the release scheduler, which now counts such
a forward when the packet leaves, and ``release_random`` kills both.
M043 is killed by ``flow_slots_full``, which needs all 64 return slots
taken at once, and M051 by ``flow_tcp_cases``. The flow tracker's M061,
which held a replay behind any lookup going back from C1, is killed by
``flow_replay_unrelated``, which counts the index passes of lookups whose
rows and fingerprint no other lookup shares. The dispatcher's M038, which took the issue-time
pending flag of a job place to zero, is killed by the bound checker's
assertion that a slice may offer its verdict only when its head job's carry
is not pending.

Top-level tests
---------------

The top-level testbench (``dv/tb``) plays a pcap through the MAC source at
line rate, or at the rate a test asks for, and checks every frame that leaves
against the reference model's expectation: its bytes, its egress ``tuser``,
per-flow order, the alert records in the ring and the counters. A frame that
the MAC source cannot hold because ingress stayed closed is lost at the
source, and every test fails on such a loss unless it says otherwise.

Where the buffer can pass ``OVERLOAD_THRESHOLD`` the model cannot tell which
packets the overload policy takes, so with ``+account_policy`` a packet with
a scan verdict in the model may leave unscanned instead (status 2), or with
``CONTROL.fail_closed`` not leave at all. Every frame must then be accounted
for exactly, and the counters are checked against what came out:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counters
     - Check
   * - 25, 59
     - counters 25 (at arrival) and 59 (at the tracker's head) add up to the
       packets that left unscanned
   * - 26, 60, 23
     - with ``fail_closed`` clear, 26 and 60 are 0. With it set, 26, 60 and
       the drop verdicts (23) add up to the frames that did not leave
   * - 21 to 24, 39, 64 to 95
     - the model's verdicts of the packets that were scanned
   * - 4 to 7
     - the frames that left on each port
   * - 34 to 36, 51, 52
     - the TCP cases add up to the scanned TCP packets
   * - 31, 32, 54
     - 31 equals the records read from the ring, and 31, 32 and 54 add up
       to the scanned packets whose verdict writes a record

A new flow shed at the tracker's head gets no record, so with
``+account_policy`` counter 45 (``FLOW_NEW``) may fall short of the model by
at most counters 59 and 60 together.

With ``+alerts_may_drop`` alone, the frames are checked exactly and only the
alert records are accounted for that way. ``+tready_room_check`` fails a test
in which ingress ``tready`` stays low for three cycles or more while the
beats in less the beats out are below 4,096 cells, because with at most four
banks full neither admission rule can close ingress. The bound counts a
dropped frame's cells until the end, so it can only let a stall pass, never
fail a correct one. The DRAM model can hold its responses for a window
(``+dram_stall_after_frames``, ``+dram_stall_cycles``), answer ``SLVERR``
(``+dram_read_error``, ``+dram_write_error``, in percent) and hold the write
channels. ``tb_models_axi_faults`` checks these against the traffic
generator.

The egress sink is ready on ``+sink_ready`` percent of the cycles, chosen at
random or, with ``+bursty``, in bursts of up to 64 cycles. ``+sink_stall``
holds egress for that many cycles from the start of traffic in either mode,
and the test fails if a beat leaves during the hold. Before the bursty sink
held egress at a rate of 0, it went on giving ready bursts during a hold.
After the change, every case that sets ``+bursty`` or ``+sink_stall`` (the
10 top-level ones and ``tb_models_stream_backpressure`` and
``tb_models_reset_in_traffic``) passed in one run each on the RTL of commit
101d9ce, among them ``top_flow_overload_backpressure_bursty``, where the
policy forwarded 401 packets at arrival.

.. list-table:: Stress and rate cases
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``top_dram_stall_imix``
     - ten slices, 2,048 new flows that fill the context cache, then IMIX at
       line rate over 1,024 flows that each evict a dirty record, with the
       DRAM responses held for 2,000 cycles from frame 2,650, overload
       accounting and the ready check. It fails unless a response waited in
       the stall
   * - ``top_imix_8_latency``
     - ten slices, IMIX at 100 Gb/s over eight flows, 600 frames, with the
       DRAM at 150 ns and reordering. The p99.9 latency must meet the
       1,200-cycle target (``+latency_target=1200``) as over 1,024 flows in
       ``top_imix_1024_latency``. It misses, with 1,848 cycles (p50 419) on
       the RTL of commit b21c966, because one packet of a flow is in scan at
       a time, so it is listed as a known failure
   * - ``top_flow_evict_remiss``, ``top_flow_evict_remiss_late``
     - 5,000 new flows at line rate, each evicting a dirty record, with the
       DRAM at 150 ns and write responses up to 40 or up to 1,000 cycles
       late. No loss and the model's outcome exactly
   * - ``top_flow_pool_recycle``
     - two waves of new flows over the ``make pnr`` pool. A returning flow
       may restart in place or come back as a new flow, so ``FLOW_NEW`` and
       ``FLOW_TIMEOUTS`` are checked as a sum
   * - ``top_flow_reset_pending``
     - reset 1,500 cycles into a DRAM stall, failing unless record reads were
       outstanding, then new flows on the same records and the old flows,
       exactly as the model after a reset (DR-27)
   * - ``top_dram_slow_open``, ``top_dram_slow_closed``
     - DRAM at 400 ns, 10,238 packets at 148.8 Mpps, most of them missing
       the cache, with overload accounting (DR-28). The buffer stays below
       the reset ``OVERLOAD_THRESHOLD`` of 7,168 cells here, so the register
       is written to 1,024, and the policy must take at least 400 packets
       (``+overload_min``)
   * - ``top_flow_write_error``
     - every DRAM write answered ``SLVERR``: the evicted flow restarts
       (``FLOW_STALE_RESTART``), and counter 57 equals the write-backs
   * - ``top_flow_new_drop``
     - 4,096 new flows at 148.8 Mpps, each evicting a dirty record, three in
       four with a drop verdict (DR-29)
   * - ``top_alert_line_rate``, ``top_alert_line_rate_ten``
     - every 64-byte packet alerts at 148.8 Mpps with host writes held until
       every frame has left: 65 records written, the rest in counter 54
       (DR-30)
   * - ``top_rate_small``
     - two slices, 4,096 minimum-size frames over 64 cached flows at
       148.8 Mpps, no loss
   * - ``top_rate_min_eight``, ``top_rate_jumbo_eight``,
       ``top_rate_uniform_eight``
     - ten slices, eight flows in turn at line rate: 4,096 frames of 64
       bytes, 16 frames of 9,216 bytes per flow, and 256 frames of sizes
       drawn uniformly from 64 to 9,216 bytes (512 took 904 CPU seconds,
       above the 900 the runner gives a test). No loss and the model's
       outcome exactly. A minimum-size frame may take at most the 1,200-cycle
       latency target and a jumbo its 2,291 scan cycles more, and
       ``+steady_window`` fails the test when the p99.9 latency of the last
       quarter of the frames exceeds that of the first quarter
   * - ``top_flow_dram_pass``
     - ten slices, 4,096 flows (four times the ``make pnr`` cache) set up
       once and then 8,192 minimum-size frames over them in random order at
       148.8 Mpps with the DRAM at 150 ns and reordering, so nearly every
       lookup reads DRAM. The flow count is scaled to the ``make pnr`` cache
       of 1,024 entries and pool of 8,192 records.
       No loss and every verdict checked
   * - ``top_flow_shed_order_open``, ``top_flow_shed_order_closed``
     - flow F's first index candidate is another flow's record (G), and F's
       packets arrive past the buffer's threshold while F's jumbo, which ends
       in a drop-flow signature, is in scan. F's packets must leave in order
       and the drop-flow verdict must hold, with ``CONTROL.fail_closed``
       clear or set. The generator gives G F's left row and fingerprint under
       a fingerprint seed equal to the left-row seed (``+equal_seeds``), which
       software may write. G ages out of the cache first (counter 58 must be
       nonzero before the jumbo arrives, ``+aged_before_frame``), so F's next
       packet misses on G and reads it back. Note that G is then cached again
       when F's packets arrive past the threshold, because every lookup of F
       passes G first, so the case does not reach a miss on an earlier
       candidate while the buffer is past its threshold. Top-level traffic
       cannot evict G in the few cycles between F's jumbo and its next packet
   * - ``top_flow_head_shed_open``, ``top_flow_head_shed_closed``
     - 2,048 returning flows whose lookups wait at the tracker's head behind
       a DRAM stall, and ``OVERLOAD_THRESHOLD`` lowered to 0 once every frame
       is in (``+shed_after_input``), so only the head sheds. Counters 25 and
       26 must stay 0, 59 or 60 must account for every frame that left
       unscanned or not at all, and at least 976 lookups must be shed
       (``+shed_min``: 2,048 less 1,024 cached, 32 open misses and 16 past
       the decision). The 32 lookups parked on open reads must leave the
       tracker once the stall ends, so counter 40 must equal the model's
       lookups. A frame the policy may drop does not keep a run going, so a
       run with a DRAM stall waits it out, and it fails if it ends with a
       DRAM read unanswered

The cases of these last four rows are too large to commit, and
``dv/tests/gen/gen_rate_cases.py`` writes them at test time. ``make rate`` runs the long versions of
the line-rate cases from ``dv/tb/rate_tests.txt``, outside CI: 16,384 frames
of 64 bytes and 48 jumbos per flow, with the latency compared over the first
and last 4,096 (or 96) frames, and 4,096 frames of uniform sizes. So far
only the 16,384-frame case has been run, once with its plusargs on the
``make test`` build (725 CPU seconds) and once by ``make rate`` on the RTL
of commit 101d9ce (235 CPU seconds, after a build of 1,190 s on one core).
The long jumbo and uniform runs have not been made.

``make rate`` also runs the flow tracker alone at full size
(``flow_miss_rate_long``, file list ``dv/unit/flow/flow_full.f``): 65,536
established flows whose records are all in DRAM after two aging passes,
then 16,384 minimum-size lookups over them in random order, with the DRAM at
60 cycles and reordering. It must keep 2.69 cycles a packet with at least 23
misses in flight, and three lookups in four must miss. The full-size cache
keeps every flow it has read back, so the lookups are fewer than the flows.

``dv/tb/tb_rate_probe.sv`` is bound into the top and watches the ports of the
tracker, dispatcher and slices as the top connects them. When the traffic
of a top-level test goes quiet it prints how long packets waited between
each pair of them, the jobs waiting in the dispatcher, each slice's jobs,
empty cycles and job spacing, and the carry reads and acknowledges.

Dropped range, return slots and reset values
--------------------------------------------

These three cases run on the two-slice build. Each is listed in
``dv/known_failures.txt`` until the RTL follows the rule it checks.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``top_flow_drop_hull``
     - the dropped range as the hull of every dropped segment of a flow.
       With the signature ``DROPPKT`` (drop) alone, each of eight flows sends
       ``......DRO``, then ``PPKT......``, which is dropped for the signature
       across the cut, then a segment that holds ``DROPPKT`` whole. The first
       dropped segment is then resent after both verdicts, or right behind
       the second segment before its verdict, and other flows resend the
       second segment, send a later segment in order before the resend, or
       resend other bytes inside the first segment and just outside the
       hull. One flow starts 20 bytes before the sequence wrap. Every frame
       and counter 37 are checked against the model
   * - ``top_flow_equal_seeds``
     - the return slots under false matches. The testbench writes one value
       into ``FLOW_SEED0`` to ``FLOW_SEED2`` (``+flow_seed``), and 96 flows
       of one address pair and destination port have source ports chosen in
       24 groups of four whose flow hash has the same top 13 bits, so each
       group shares a row and a fingerprint. Six rounds in a new random
       order each send a 4-byte segment of every flow (``..EV``, then
       ``IL..``) in 60-byte frames at the line rate, and every second
       segment alerts for ``EVIL``. That is more alerts than the ring writes
       take, so the records are accounted for as written or counted
       (``+alerts_may_drop``). Every checker is bound, so the return slots'
       ``a_pick_wait_bound`` must hold as well as the model's output
   * - ``top_register_reset_values``
     - every address from ``0x000`` to ``0x09C`` and every counter from 0 to
       95 is read right after reset, while the index sweep still holds
       ingress closed, and again once ``STATUS.ready`` is set
       (``+register_reset_check``). Each value must be the reset value of
       the interface specification's register map, or 64 for
       ``FLOW_SWEEP_INTERVAL`` as the flow-tracking specification gives it.
       A field without a stated value, an unlisted address, a write-only
       register and every counter must read 0, and ``STATUS.ready`` must
       read 0 in the first pass and 1 in the second. The case then runs
       ``split_chunk`` as ``top_split_chunk`` does

On the RTL of commit b21c966 the three cases failed as follows, each run
through ``dv/run_tests.py`` with its filter:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Seen in the run
   * - ``top_flow_drop_hull``
     - 13 frames out that the model drops for the range, counter 37 at 1
       where the model gives 14 and counters 4 to 7 higher by those frames,
       every other frame as the model. This is exactly the model's output
       under the earlier rule, which kept the latest dropped segment alone
   * - ``top_flow_equal_seeds``
     - ``a_pick_wait_bound`` failed for slot 20 at simulation time 17,455
       (cycle 8,727), a few hundred cycles after the first frame. Run again
       by hand with ``+verilator+error+limit+100000``, so that the
       simulation went on past the failures, the assertion failed for 37
       slots from 20 to 63 up to time 21,483, and every frame, alert record
       and counter was as the model gives (13 records counted in counter 54)
   * - ``top_register_reset_values``
     - ``FLOW_SWEEP_INTERVAL`` read 0 in both passes, and every other
       register and counter read its reset value

The testbench's MAC source offers frames at the line rate at most, so
``top_flow_equal_seeds`` sends its 60-byte frames one every 2.69 cycles and
not closer.

Combined cases
--------------

The cases below put together rules of the specification that the other
top-level cases check one or two at a time. Each runs on the two-slice build
with the DRAM at 150 ns and reordered responses, and is checked like every
other top-level case: every frame that leaves with its ``tuser``, every drop
with its reason, every alert record, every counter that the model gives and
no frame lost at the MAC source.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Rules checked together
   * - ``top_flow_header_mix``
     - Packet classes and the flow key at once. Each segment of 14 tracked
       TCP flows takes other VLAN tags (none, one or two, with ``0x8100`` and
       ``0x88A8``), IPv4 options, IPv6 extension headers (up to four, the
       atomic fragment header among them) and TCP options than the segment
       before, so its payload starts at another offset while the flow's
       carry goes on. Signatures are cut across such segments, and the flows
       go through every TCP case of the flow-tracking specification
       (resends with the same and with other bytes, overlaps, gaps, and
       segments 2^30 ahead of and behind the expected sequence number), two
       of them across the sequence wrap. Fragments of the same 5-tuples come
       between the segments and must leave unscanned without touching the
       flow. A split ``KILLFLOW`` drops the rest of its flow, a drop verdict
       gives a dropped range, and two UDP flows under the same headers carry
       nothing
   * - ``top_flow_backpressure_drop``
     - Egress backpressure, a held alert path and drops at once. Egress
       takes a beat on 40% of cycles in bursts, and the host takes no write
       until every frame has left, so the alert queue fills and counts its
       drops (counter 54) while frames wait for egress. Drop verdicts, a
       split drop-flow signature and resends into dropped ranges free cells
       without egress, beside MAC errors, truncated frames and ARP frames
       forwarded unscanned. 1,100 new flows in the middle evict the 112
       tracked flows, whose next packets read their records from DRAM. Frames
       are checked exactly, and alert records as written or counted
       (``+alerts_may_drop``)
   * - ``top_flow_reset_alerts``
     - Reset with work open in every part of the block. Every packet before
       the reset alerts, and the host answers writes up to 600 cycles late,
       so records are queued and in flight. The DRAM holds its responses from
       frame 1,300, and the reset comes 1,500 cycles into the stall with
       record reads open (``+require_pending_reads``), under egress
       backpressure and with interrupts coalesced by a count of 8. The frames
       and records out before the reset must match the model. After it the
       model starts from reset, so the ring starts at entry 0, every flow is
       new (1,200 of them on records the old flows left in DRAM), and the
       coalescing rule must hold again
   * - ``top_flow_epoch_load``
     - A table load under traffic. The second load over the host port starts
       once frame 599 is in and runs while frames 600 to 1,799 of 224 flows
       with split signatures are scanned at a fifth of the line rate, and the
       frames behind wait at the source until it ends. The testbench fails
       unless every frame up to 1,799 was in when the load ended, so those
       are scanned under generation 1 and the rest under generation 2. The
       last segment of every flow before the switch ends in the first half of
       a signature, so its next segment offers a carry of the old
       generation, which must be refused and counted (counter 30 is 224),
       and alert records must name the generation of their packet
   * - ``top_flow_overload_backpressure_open``,
       ``top_flow_overload_backpressure_closed``
     - The overload policy driven by egress backpressure rather than by a
       slow DRAM, with ``CONTROL.fail_closed`` clear or set. Egress takes
       nothing for the first 30,000 cycles of traffic, so the buffer passes an ``OVERLOAD_THRESHOLD`` of 1,000 cells while
       packets of 512 new flows arrive, and about 320 packets arrive past
       it. The policy must take at least 100 of them (``+overload_min``).
       Later, 1,100 new flows evict the 512, which come back through record
       reads. One packet in eight alerts and one in eight drops, each with
       its signature whole inside the packet, and the policy accounting of
       ``+account_policy`` and the ready check of ``+tready_room_check``
       apply
   * - ``top_flow_deep_bytes``
     - Carries of one to three valid bytes with deep headers at the line
       rate. Eight flows send their streams of signatures one to three bytes
       a segment, in runs of back-to-back segments of one flow, each segment
       behind headers that put its payload at byte 94 to 170, so a signature
       such as ``SPLITSIG`` or ``00 00 00 01`` is completed over up to eight
       segments that may run on either slice, and windows before the first
       valid carried byte must stay masked
   * - ``top_flow_row_crowd``
     - Lookups that meet on one index row, with carries and DRAM reads. 48
       flows share their left row (six times its eight entries), so most of
       them live in their right rows or the stash, and their lookups are held
       behind each other's on that row. Their signatures are cut across
       segments, and once 1,100 new flows have evicted them from the cache
       every lookup reads its record back from the reordering DRAM, so
       order, carry and the flow key must survive the row's holds and the
       misses at once
   * - ``top_flow_random_3``
     - The random generator of ``top_flow_random_1`` from a new seed, with
       the options added for it: every TCP segment in a random header shape
       as in ``top_flow_header_mix``, fragments of the flows' own 5-tuples
       and resends that start inside the last segment and run past it. DRAM
       write responses come up to 1,000 cycles late and host write responses
       up to 400, interrupts are coalesced by a count of 16, egress takes a
       beat on half the cycles in bursts, and a reset after 2,500 frames is
       followed by a load over the host port and the whole pcap again

Each case was run once on the two-slice build of this RTL, through
``dv/run_tests.py`` with the filter of the case. All but
``top_flow_row_crowd`` passed, and that case found a fault of the design,
described below the table:

.. list-table::
   :header-rows: 1
   :widths: 35 15 50

   * - Test
     - CPU seconds
     - Seen in the run
   * - ``top_flow_header_mix``
     - 8
     - 349 frames out and 35 dropped as the model, 132 records, 59 of the
       231 continued packets on another slice than the packet before
   * - ``top_flow_backpressure_drop``
     - 32
     - host writes let go at cycle 74,709 with every frame out, 65 records
       written and 293 counted in counter 54
   * - ``top_flow_reset_alerts``
     - 78
     - reset at cycle 29,435 with 32 record reads open, then 2,165 frames
       and 964 records as the model
   * - ``top_flow_epoch_load``
     - 135
     - load from cycle 180,020 to 326,967, with frame 1,799 the last one in,
       counter 30 at 224 and 436 records
   * - ``top_flow_deep_bytes``
     - 6
     - 536 frames out and 30 dropped as the model, 187 records, 51 of the
       558 continued packets on another slice than the packet before
   * - ``top_flow_row_crowd``
     - 4
     - failed on the carry pacer checker's ``a_room`` on slice 0 at cycle
       19,787, while the slices worked off the backlog after every frame had
       come in; passes since the pacer was made as deep as the slice's job
       places
   * - ``top_flow_random_3``
     - 174
     - reset at cycle 134,707 after 2,502 frames, then 4,119 frames and 429
       records as the model, 42 alert interrupts
   * - ``top_flow_overload_backpressure_open``
     - 55
     - 410 packets forwarded unscanned at arrival (counter 25) and none at
       the tracker's head, 377 records
   * - ``top_flow_overload_backpressure_closed``
     - 53
     - 333 packets dropped at arrival (counter 26) and none at the
       tracker's head, 408 records

The fault was a carry pacer that held eight writes, where the slice has no
ready for its carry-out and can finish short packets faster than the pacer
lets writes leave (one every ``SLICES + 1`` cycles). Its queue now holds
``SLICE_JOBS`` writes in a RAM. Every queued write belongs to a job place that
the dispatcher frees only after the write's acknowledge, so the queue cannot
overflow. The same case on the two-slice build then passed.

The ten-slice build was not run with these cases. ``top_flow_epoch_switch``
was run again after the testbench change for ``+epoch_load_at``, and
``top_dram_slow_open`` after the one for ``+overload_min``, and both passed.
In that run of ``top_dram_slow_open`` the overload policy took no packet
(counters 25, 26, 59 and 60 all 0), because the buffer never passed the
reset threshold of 7,168 cells, so its policy accounting held trivially.
``top_dram_slow_closed`` was not run.

Both slow-DRAM cases now lower the threshold to 1,024 cells. The buffer held
at most 1,629 cells in the run above and 5,568 in a trial with the DRAM at
1 us, so more latency alone does not reach the reset value. A trial of the
fail-open case at 1,024 cells failed only on counter 45, because new flows
shed at the tracker's head get no record, and the testbench now checks that
counter as a range under ``+account_policy``. Then both passed in one run
each on the two-slice build of the RTL of commit 101d9ce:

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Test
     - CPU seconds
     - Seen in the run
   * - ``top_dram_slow_open``
     - 68
     - 1,081 packets forwarded unscanned (544 at arrival, 537 at the
       tracker's head), 9,666 frames matched, at most 1,036 cells in use,
       counter 45 at 3,917 against 3,557 to 4,094
   * - ``top_dram_slow_closed``
     - 34
     - 874 packets dropped by the policy (389 at arrival, 485 at the
       tracker's head), 8,782 frames matched, at most 1,033 cells in use,
       counter 45 at 3,960 against 3,609 to 4,094

Chain handover
--------------

A packet that continues the flow its slice scanned last may start right
behind that flow's previous packet, with the lane states passed on inside
the slice. At the ports nothing changes: every occurrence in an in-order flow
is reported exactly once. We cannot pick a slice from the ports, so the two
cases below shape the traffic. A TCP jumbo of a third flow (2,291 scan
cycles) holds one of the two slices, and the short segments behind it all go
to the other slice in arrival order. The probe bound into the flow tracker
counts the continued packets that come back to their flow's slice behind
another flow's carry write, and ``+min_returns`` fails a case that saw too
few. Signatures are in ``chain.sigs``, each in its own statistics group.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Case
   * - ``top_flow_chain_return``
     - Flows F and G, 48 blocks behind a jumbo. F ends in ``EVIL``, G sends
       two segments and F goes on with ``CODE``, all within a few cycles. G
       keeps F's sequence numbers, and its segment at F's next number starts
       with ``CODE``, so a carry or lane state taken from the wrong flow
       either loses ``EVILCODE`` in F or finds it in G. Then 24 blocks of F,
       an old retransmission of F (wholly old, a copy of the first half, or
       ending at the expected number with other bytes) and F again. At least
       32 returns are required, where the 48 blocks give one or two each
   * - ``top_flow_chain_split``
     - ``ABCDEFGH`` and ``ZZZZABCDQQQQ``. A segment ends ``ZZZZABCD`` with
       its stream length at each remainder modulo 4, and the next one starts
       ``EFGH`` (or ``QQQQ`` once for every remainder), right behind it or
       behind a segment of flow H that starts ``EFGH`` at the same sequence
       number. Half the groups run behind a jumbo, and at least 6 returns are
       required

Both passed in single runs through ``dv/run_tests.py`` on the two-slice
build of this RTL:

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Test
     - CPU seconds
     - Seen in the run
   * - ``top_flow_chain_return``
     - 255
     - 991 frames as the model, 72 records (``EVILCODE`` once in each of the
       72 blocks, never in G), 136 continued packets back on their slice
       behind another flow and 68 handed to the other slice
   * - ``top_flow_chain_split``
     - 42
     - 272 frames as the model, 32 records (one a group), 15 continued
       packets back on their slice behind another flow

End of a case
-------------

A top-level case ends once its traffic has settled for 2,000 cycles
(``+settle_cycles``), that is when every frame and alert record that the
reference model expects is out and neither memory model has a transfer open.
A hang never settles, so the case then ends 20,000 cycles after the last
frame out, and its closing checks report what is missing. Cases with a timer
of their own (interrupt coalescing, a held ring, held host writes, an idle
period, an epoch switch still to come) and cases whose policy may drop frames
or alerts always wait the 20,000 cycles.

In single runs of the two-slice build without coverage, on 8 cores under a
load of about 12, ``top_headers`` took 7 CPU seconds instead of 14, and
``top_flow_reset_resume``, whose two cases both settle, 136 instead of 154.
The figures without the early end come from the same build run with
``+settle_cycles=1000000``. ``top_flow_random_1`` did not settle, so it
still waits the 20,000 cycles, and spends its time in traffic (546,033
cycles in all) and in its table load, which took 146,882 cycles before the
reset. With its first image preloaded it took 186 CPU seconds instead of
275, and ``top_flow_random_2`` 194.

Table load at the start of a test
---------------------------------

After reset a test writes the ring and policy registers and then loads the
table image. Over the host port the 1,377,104-byte image of the ``make pnr``
tables takes 146,882 cycles, which is most of a short test. For example
``top_headers`` runs about 170,000 cycles, of which its 43 frames take about
3,600 and the quiet cycles that closed every case took the rest.

So most top-level tests preload the image instead (``+table_preload``). The
testbench reads the image back from the host-memory model and writes it
straight into the idle epoch of every table RAM of every slice, packed as
that table's loader packs it. The helpers that do this are bound into the
TriBiCa lookups, the list memories, the chain steps, the scan lanes and the
table manager (``dv/tb/tb_table_preload.sv``, built in with
``MGD_TB_PRELOAD``). The table manager gets the epoch's seeds and port
ranges and is left in the last settle cycle of a good load, so the design
itself switches the epoch, counts the generation, sets ``TABLE_STATUS`` to
good and raises the load-done interrupt, as at the end of a real load. The
address and length registers are written through the register port. The
test then waits for ``STATUS.ready``, which a real load always outlasts. At
``make pnr`` sizes it rises about 8,200 cycles after reset, when the release
scheduler's sweep of the buffer cells ends. The flow index clear takes 1,024
of those cycles.

These tests keep the real load, because the load or what follows a reset is
what they check:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Tests
     - Checked
   * - ``top_bad_image_header``, ``top_bad_image_length``,
       ``top_bad_image_crc``
     - the header, length and CRC checks of a load
   * - ``top_flow_epoch_switch``
     - a second load and the epoch switch under traffic
   * - ``top_reset_in_traffic``, ``top_reset_idle``,
       ``top_flow_reset_resume``, ``top_flow_reset_mid``,
       ``top_flow_reset_pending``
     - reset, the clears and sweeps after it, and the load again
   * - ``top_flow_random_1``, ``top_flow_random_2``
     - reset under random traffic and the load again, with the first
       image preloaded
   * - ``top_no_image_open``, ``top_no_image_closed``
     - no image at all

Every build keeps the flow index at its full size for the build (1,024 rows
at ``make pnr`` sizes). Its clear runs beside the longer sweep of the release
scheduler, so fewer rows would not shorten a test, and the tests of the
clear would then need a second two-slice build.

Both ways gave the same frames, verdicts, carry writes and flow tracker
counters, and every counter that the model predicts matched exactly, in the
three tests below. The figures are single runs of the two-slice build of
``make test`` (``dv/tb/tb_top_small.f``), started by hand with each test's
plusargs at a load average near 20 on 8 cores. The simulation ran at 2,500
to 3,700 cycles a CPU second. All 45 two-slice tests that take the preload
were then run with it by the test runner at ``-j 2``: 43 passed and the two
known failures failed as listed, in 895 CPU seconds in all. The ten-slice
build was verilated with the preload, but its tests were not yet run with it.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Test
     - Real load, cycles and CPU seconds
     - Preload, cycles and CPU seconds
   * - ``top_headers``
     - 170,500 and 63.6
     - 31,500 and 12.4
   * - ``top_flow_tcp_cases``
     - 167,500 and 61.1
     - 29,000 and 11.3
   * - ``top_flow_evict_remiss``
     - 181,000 and 60.2
     - 42,500 and 13.9

Coverage
--------

We measure line and branch coverage with Verilator (``--coverage-line``) and
count the cover points with ``--coverage-user``. Toggle coverage is off
because nothing asks for it and it slows the runs most. ``make coverage``
builds every testbench with coverage, except the ten-slice top
(``dv/tb/tb_top.f``), runs its tests and merges the data. In ``make ci`` the
same coverage builds give the test verdicts, the coverage data and the bases
of the mutants' builds, so nothing is built twice. The ten-slice top-level
tests are built and run without coverage, because they are the longest
chain of CI and run the same RTL lines as the two-slice top. So coverage
comes from every unit test, the testbench model tests and every two-slice
top-level test.

``dv/coverage_report.py`` keeps the points of files under ``rtl/`` and the
cover points of ``dv/checkers/``. It counts a line or branch once however
many instances, parameter sets or testbenches ran it, merges the tests with
``verilator_coverage``, and takes the line and branch totals of each unit
from ``verilator_coverage --report summary``. The report goes to
``build/coverage/report.txt`` and the annotated sources to
``build/coverage/merged/annotated/``. Verilator counts statements of
procedural blocks (lines) and the arms of ``if`` and ``else`` (branches).
Continuous assignments carry no point.

The goal is 90% of lines and 90% of branches over ``rtl/``, and every cover
point hit. The target fails below either figure, when a cover point is never
hit, when a test that feeds coverage fails, wrote no data or wrote a line that
does not parse, and when an RTL file with procedural code has no point in any
build. A cover point listed in ``dv/known_failures.txt`` as
``cover:<label> <reason>`` is reported as known and does not fail it. A known
failure's data are not counted. No line is excluded.

Cover points
------------

A cover point is a labelled ``cover property`` in a bound checker. Points in a
``generate`` loop are counted once for all of its iterations.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Point
     - Checker
     - Case
   * - ``c_class``
     - parser
     - a descriptor of any packet class
   * - ``c_class_truncated``, ``c_class_bad_length``, ``c_class_too_deep``, ``c_class_fragment``, ``c_class_mac_error``
     - parser
     - a descriptor of each error class
   * - ``c_credit_exhausted``
     - parser
     - the parser holds off the buffer writer
   * - ``c_frames_two_apart``
     - parser
     - two frame starts exactly two cycles apart, the closest the parser
       allows (``a_start_spacing`` asserts that no two start in consecutive
       cycles)
   * - ``c_desc_stalled``
     - parser
     - a descriptor waits for the scan policy
   * - ``c_ingress_backpressure``
     - buffer writer
     - ingress beat held off
   * - ``c_reset_mid_frame``
     - buffer writer
     - reset while a frame is being written
   * - ``c_urgent_read_beside_egress``
     - packet buffer
     - an urgent engine read in the same cycle as an egress read
   * - ``c_list_near_capacity``, ``c_append_while_pop``, ``c_append_to_emptying_list``
     - dispatcher ready list
     - a ready list within two places of the packets it can hold (the buffer's cells less the jobs in the slices' job queues), and appends that meet a pop
   * - ``c_continued``, ``c_carry_read``, ``c_job_with_choice``, ``c_reason``, ``c_credits_out``
     - dispatcher
     - a job that continues the slice's flow, a job that reads its carry,
       a job that more than one slice can take, each hold reason, and a
       slice with no job queue credit left
   * - ``c_carry_mismatch``
     - engine slice
     - a carry-in whose tags do not match, so the scan starts at the root
   * - ``c_both_epochs_in_slice``
     - engine slice
     - packets of both epochs in one slice after a switch
   * - ``c_events_past_record``
     - verdict unit
     - more qualifying events than the record holds
   * - ``c_drop_flow_verdict``
     - verdict unit
     - a drop-flow verdict
   * - ``c_released_after_predecessor``
     - release scheduler
     - a packet released when its flow predecessor has gone
   * - ``c_drop``
     - release scheduler
     - a dropped packet's cells freed without egress
   * - ``c_egress_backpressure``
     - egress
     - egress beat held off
   * - ``c_image_rejected``
     - table manager
     - a table image rejected by its header, length or CRC check
   * - ``c_load_while_scanning``
     - table manager
     - an image load while slice 0 scans under the active epoch
   * - ``c_evict``
     - flow cache
     - a context evicted
   * - ``c_false_match_return``
     - flow cache
     - a lookup returned after a fingerprint false match
   * - ``c_overload_shed``
     - flow cache
     - a lookup that left with the overload fate
   * - ``c_clear_done``
     - flow cache tag rows
     - the clear of the tag rows after reset ended
   * - ``c_ring_full_drop``
     - alert DMA
     - an alert record dropped on a full ring
   * - ``c_read_beside_write``
     - registers
     - a register read and write in the same cycle

Measured coverage
-----------------

The figures below come from the coverage run of ``make ci`` (``.ci/run`` from
a clean clone), which counted 188 passed tests: every unit and testbench
model test and every two-slice top-level test, less the known failures.
Counts are Verilator's points, not source lines.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Lines
     - Branches
   * - alert
     - 100.0% (52 of 52)
     - 100.0% (78 of 78)
   * - buffer
     - 100.0% (67 of 67)
     - 97.7% (125 of 128)
   * - common
     - 100.0% (16 of 16)
     - 100.0% (42 of 42)
   * - dispatch
     - 100.0% (55 of 55)
     - 100.0% (114 of 114)
   * - engine
     - 99.4% (155 of 156)
     - 100.0% (270 of 270)
   * - flow
     - 100.0% (270 of 270)
     - 98.8% (581 of 588)
   * - parser
     - 96.9% (63 of 65)
     - 95.2% (59 of 62)
   * - regs
     - 97.7% (86 of 88)
     - 97.0% (64 of 66)
   * - release
     - 100.0% (54 of 54)
     - 99.2% (123 of 124)
   * - table
     - 98.0% (48 of 49)
     - 100.0% (70 of 70)
   * - top
     - 100.0% (8 of 8)
     - 100.0% (20 of 20)
   * - verdict
     - 100.0% (29 of 29)
     - 100.0% (56 of 56)
   * - total
     - 99.3% (903 of 909)
     - 99.0% (1,602 of 1,618)

All 35 cover points were hit, ``c_list_near_capacity`` by the dispatcher
tests, which fill the ready list with every slice closed, and
``c_frames_two_apart`` by the parser tests. It replaced
``c_frames_back_to_back``, because the parser never starts two frames in
consecutive cycles (``a_start_spacing``). ``c_credits_out`` came after
that coverage run and has not been counted by it. The dispatcher tests reach
it whenever the slices are closed, and check that the jobs that leave then
number exactly the slices' queue places.

A cover point listed in ``dv/known_failures.txt`` as a ``cover:`` line is
reported as known instead of failing, and a listed point that is hit is
reported in a note, so its line can go.
