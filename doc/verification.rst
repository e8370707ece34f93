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
     - Verilator ``-Wall`` and slang on each shipped build.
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
other than killed, waived or open, and a mutant table with more than two
waived rows. ``coverage-report`` fails as described under Coverage.

Order of the work
-----------------

``dv/run_tests.py`` keeps ``JOBS`` processes busy. Each build is two jobs:
Verilator, which runs on one core and holds one slot, and then the C++
compiler, which holds up to ``BUILD_JOBS`` slots. Tests run one a slot, each
after its own build. Whatever may start next, the job at the head of the
longest remaining chain goes first, where a build counts its own time and
that of its longest test. The times come from ``dv/run_times.txt``, so the
ten-slice top is built first, its compiler gets one process a slot, and its
long runs start as soon as it is built, while the short unit builds and
tests fill the other slots.

``dv/run_times.txt`` holds the wall-clock seconds of every build, Verilator
and compiler job, test and mutant, each under the description of the run
that measured it. ``--save-times FILE`` replaces the lines of the jobs that
ran and keeps the others, so a partial run can bring part of the table up to
date. ``dv/run_tests.py --estimate`` runs nothing and plays the same order
with those times, printing the seconds the run would take and the chain of
jobs that ends last. For example the test target of CI is estimated with::

    python3 dv/run_tests.py --estimate -j 8 --build-jobs 4 --coverage --mutants \
        --generate dv/unit/slice/gen_slice.py

A job that the table does not list counts as its longest sibling on the same
build, or a minute, and a build given as a whole is taken as one tenth
Verilator and nine tenths compiler. The estimate is only as good as the
table, whose times change with the load of the machine.

Mutants
-------

The rows of ``dv/mutants/mutants.csv`` are deliberate test bugs. Each names a
line of ``rtl/``, its replacement and the test that should catch it. In CI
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

Note that Verilator numbers the temporaries of its DFG optimizer across the
whole design and declares them in the modules' headers, so one changed line
can change a header that most files include. M034 changed one of the 24 C++
files of ``tb_verdict``, but M019, which stops the engine slice's verdict
queue, changed 65 of the 519 files of ``tb_engine`` with headers among them,
and make compiled nearly all of them again.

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
   * - waived
     - The test passed, and the row's status starts with ``waived:`` and
       gives the reason. At most two rows may be waived.
   * - open
     - The test passed, and the row's status starts with ``open:`` with its
       reason. The row stands in the README's known issues.
   * - survived
     - The test passed and the row is neither waived nor open. This fails CI.
   * - does not build, timed out, line gone, no verdict
     - The copy did not build, the test reached its CPU limit, the line no
       longer holds the old text, or the test does not pass without the
       mutant. Each fails CI and none is a kill.

A survivor that may be equivalent can be proved so with eqy, outside CI, for
the units that ``dv/mutants/prove_equivalent.py`` has a setup for (the
verdict unit so far). For example ``python3 dv/mutants/prove_equivalent.py
M034`` copies the files it needs twice under ``build/mutants/equivalence/``,
applies the row to one copy and compares both from reset. Nets of the same
name are matched and cut the designs into parts, except the packet framing
flags, the tags they capture and the sums that read them, which are proved
together as one sequential circuit with pdr. A register that the RTL leaves
without reset is unknown at the start, and the mutant must agree wherever
the RTL's value is known.

The verdict setup has two limits. ``dv/mutants/mgd_verdict_framed.sv`` wraps
the unit so that a scan cycle opens a packet exactly when none is open, as
the scan feeder sends them and the bound checker asserts, so the proof holds
for legal framing only. And the full unit takes more memory than the machine
can spare, so both copies have 20 events a cycle in groups of two, 4
recorded events and 4 port ranges. The tree then has 16 leaves and 4 levels
as at full size, and the framing logic has one stage a level whatever the
sizes.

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
     - counter 25 equals the packets that left unscanned, and 59 is at most
       25 (the tracker's share of the overload policy)
   * - 26, 60, 23
     - with ``fail_closed`` clear, 26 and 60 are 0. With it set, 26 plus
       the drop verdicts (23) equal the frames that did not leave, and 60 is
       at most 26
   * - 21 to 24, 39, 64 to 95
     - the model's verdicts of the packets that were scanned
   * - 4 to 7
     - the frames that left on each port
   * - 34 to 36, 51, 52
     - the TCP cases add up to the scanned TCP packets
   * - 31, 32, 54
     - 31 equals the records read from the ring, and 31, 32 and 54 add up
       to the scanned packets whose verdict writes a record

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
       the cache, with overload accounting (DR-28)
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
     - a ready list within two cells of full, and appends that meet a pop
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
