# Mangalia-DPI

Mangalia-DPI is an inline content-inspection block for a firewall SoC. It sits
between a 100GbE MAC and the forwarding pipeline, stores every frame, parses
its headers, scans TCP and UDP payloads against up to 8,192 byte-string
signatures of 1 to 128 bytes, and then forwards, flags or drops the frame.
The exact-match core is the trie-bitmap minimal perfect hash of "A 10-Gbps
High-Speed Single-Chip Network Intrusion Detection and Prevention System"
(sections IV and V), with 4-byte chunks, a chain state per byte alignment, a
state-indexed continuation table, separate 1-, 2- and 3-byte suffix
detectors and an output detector keyed by state.

```
 ingress AXI-S 512b                                          egress AXI-S 512b
 ---+--> packet buffer (512 KB, 8 banks) -------------> egress ------------->
    |          ^ engine reads                              ^ release jobs
    v          |                                           |
  parser --> scan policy --> flow tracker --> dispatcher --> engine slice x10
    |                          ^  ^                         (scan engine, chain
    |     DRAM AXI4 256b <-----+  | carry, completions       resolver, verdict unit)
    |                             +---------- completion <-------+ verdicts, carry
    |                                              |
    |                                              v
    |                                       release scheduler
    +--> alert DMA <-- verdicts -------------------+
 host AXI4 128b <--> table manager (image DMA, CRC-32, two epochs) --> slices
                <--- alert DMA (ring writes)
 AXI4-Lite 32b  <--> registers, 64-bit counters --> irq
```

## Documents

- `doc/interface.rst`: ports, registers, packet classes, scanning rules, the
  table image format, the compiler's limits, alerts and what reset does.
- `doc/flow_tracker.rst`: the flow tracker and its Murphi models.
- `doc/architecture.rst`: the microarchitecture, memories and budgets.
- `doc/design_review.rst`: review findings and the test that covers each.
- `doc/verification.rst`: the checks, the coverage goals and the cover points.
- `doc/formal.rst`: the formal proofs and their deliberate faults.
- `syn/results.rst`: the synthesis and layout results.
- `include/mgd_regs.h`: the register map for software.
- `tools/README.rst`: which tool runs each step.

## Features on main

- Parser for Ethernet with up to two VLAN tags, IPv4 with options, IPv6
  with up to four extension headers, TCP and UDP, with the nine packet
  classes of the specification, their counters and action registers. The
  header window is stored once per frame and read by offset.
- Packet buffer of 8 banks x 1,024 cells of 64 bytes, with a write that never
  waits, per-bank free lists, packet IDs with a 16-bit allocation
  generation, urgent engine reads ahead of egress, writes steered away from
  banks whose urgent reads have waited longest, and admission of a frame
  only while the six emptiest banks hold room for a 9,216-byte frame, so
  three banks keep free cells to the end of every admitted frame.
- Scan policy (class, no-image and overload policies with their counters),
  a descriptor queue of 8,192 entries in front of the flow tracker, so a
  tracker that waits on DRAM fills the buffer and never closes ingress by
  itself, and a dispatcher with per-flow order, flow holds until the carry
  write is acknowledged (the acknowledge names the job by its tag), and late
  binding of packets to the least-loaded slice, fed by credits for the six
  places of each slice's job queue. The fate of an unscanned packet is kept by head cell, so it stays
  with its packet when the flow tracker reorders packets of different flows.
- Engine slices (10 at full size) on the rebuilt matching tables: four
  positions a cycle, TriBiCa chunk, short, pair, suffix and output
  detectors, the one-cycle chain step with its continuation RAM and 16
  ranges, flattened output lists with the rule inline, 23 events per lane
  a cycle all qualified in that cycle, 16 recorded events and exact counts,
  carry with a valid-byte count and tag checks. A slice keeps 32 packets
  between scan start and verdict and forwards its saved carry to a job
  that continues the flow it scanned last, through a register between the
  lanes, so such a job starts one cycle after the packet that saved the
  carry. Its cell walk
  runs ahead of the scan, so frames of up to four cells start one per scan
  time. Scan time depends on payload length alone.
- Table compiler for any 8,192 signatures of 1 to 128 bytes within the
  specification's limits, at 18-bit states (262,144 per lane and epoch),
  rejecting by name the key or state that does not fit. Table manager
  loading format-version-2 images with header, length and CRC-32 checks into
  the idle epoch once no packet in flight uses it, and switching epochs
  between packets.
- Release scheduler that takes a linked packet every two cycles, with its
  egress jobs queued in a RAM of one entry per buffer cell, so a held egress
  does not stop links and verdicts, and egress, with drop paths that free
  cells without egress.
- Alert DMA writing two 64-byte ring entries per alert into the host ring,
  with up to 40 records in flight, publishing the producer index after the
  write responses, with interrupt
  coalescing by count and by time and counts of records dropped on a full
  ring, a full queue or a write error.
- AXI4-Lite registers, 64-bit counters per port, per action, per statistics
  group and for every drop, scan profile register and a level interrupt.
- Flow tracker between the scan policy and the dispatcher. Its flow index
  has two banks of rows of eight, a 64-entry stash and a record pool,
  refilled by a table sweep that frees flows idle past `FLOW_TIMEOUT` and
  moves stash entries into freed row entries, and it is cleared after reset
  before ingress opens. The 4,096-entry write-back context cache keeps its
  tags in set-indexed row RAMs read a cycle ahead (cleared after reset with
  the index) and has an aging sweep. While the buffer is past its threshold
  a miss on a lookup's last candidate, or a new flow, takes the overload
  policy at the tracker's head. Up to 32 DRAM misses are outstanding with
  reordered responses, a fill enters the cache stage with its first waiting
  packet (two cache-stage cycles a miss), later packets join a miss, and
  64 write-backs can be in flight, with a re-miss of the
  same record waiting for its response. DRAM error responses are counted
  and the flow restarted, also on the next miss of a record whose write-back
  failed. The tracker applies the TCP sequence cases, carry, drop-flow and
  the dropped range at completion. The dropped range is the hull of every
  segment the flow dropped for its verdict, so the resend of any of them is
  dropped again. Per-flow order holds through fingerprint false matches:
  every admitted lookup owns one of 64 return slots, age is admission
  order, a lookup held behind an older one of its rows waits in its slot,
  and the waiting lookups are offered to the index in turn. The DRAM master carries every record read and
  write-back.
- A Python reference model (table compiler with reseeding, table-driven
  scanner, brute-force matcher, verdict, parser, flow and flow-index
  placement models), pcaps written by scapy and checked against tshark, a
  SystemVerilog testbench with MAC, DRAM, host and register models, and two
  Murphi models of the flow tracker (the message model covers the revised
  index with its stash, record pool, pending installs and sweeps).

## Running the checks

The test command is `make ci`. It runs `lint`, `elab`, `test`,
`coverage-report` and `formal` side by side, with the mutants of
`dv/mutants/mutants.csv` run by the test runner, and ends with one verdict
line per target. `.ci/run` installs what they need (perl and tshark from
Debian, scapy and pytest from PyPI) and then runs it. `make formal` runs the
SymbiYosys proofs of `dv/formal`, a four-state run of each proven unit's
test and one of a two-slice top-level case from x, as the formal
verification document describes. The targets take the
cores that the run may use (`nproc`, so `taskset` limits them too). The test
runner keeps one process a core busy (`JOBS`) and compiles a build with up
to four (`BUILD_JOBS`), lint runs one Verilator or slang process a core, and
the formal target runs one proof a core, four at most (`FORMAL_JOBS`).
`make model` runs the Murphi models (rumur from Debian), `make synth`
synthesizes the units and
both tops, and `make pnr` lays out the units listed in `tools/tools.mk`.
None of these three is part of CI. Functional top-level tests run the `make
pnr` build with its two slices (`dv/tb/tb_top_small.f`), and the tests that
measure the targets run all ten slices (`dv/tb/tb_top.f`). Most top-level
tests preload the table image into the slices from the testbench rather than
load it over the host port, and the tests of the load, the epoch switch and
resets keep the real load. The slice and line-rate cases too large to commit
are written at test time, and only when a test that reads them is run, so
`make test TEST_FILTER='^flow_'` starts at once. A top-level case ends 2,000
cycles after every expected frame and alert record is out and the memory
models are idle, or 20,000 cycles after the last frame out otherwise. The
commands of the synthesis and simulation tools stand in `tools/`.

In CI every testbench except the ten-slice top is built once with line,
branch and user coverage, and those builds give both the test verdicts and
the coverage data. So coverage comes from every unit test, every testbench
model test and every two-slice top-level test that passes, and not from the
ten-slice runs. `make coverage` runs the same tests on their own. The
verification document (`doc/verification.rst`) describes the checks, the
coverage goals and the cover points.

## Measured results

Top-level figures use the small tables of the `make pnr` configuration,
because the full tables do not fit a simulation. They run all ten slices
with the flow tracker, flows scanned one packet at a time, and the DRAM
model at 150 ns (60 cycles) with reordered responses. The figures were read on
earlier commits, where a row names no commit, and those of `make rate` on
the RTL of commit 101d9ce. Every test of `make test` below but
`top_imix_8_latency`, a known failure, passed its bound again in the
`.ci/run` of commit f40d4c3 (241 tests, 255 reference-model tests), but
the figures it printed were not read again.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Latency, last byte in to first byte out, 99.9th percentile, IMIX at 100 Gb/s, 1,200 frames over 1,024 flows | 1,200 cycles | 641 cycles (p50 244, max 644), no frame lost | `make test` (`top_imix_1024_latency`) |
| The same over 8 flows | 1,200 cycles | missed: 1,848 cycles (p50 419), no frame lost; a known failure | `make test` (`top_imix_8_latency`) |
| Loss at 100 Gb/s, eight flows, 64- to 9,216-byte frames | no loss | 640 of 640 frames out (p99.9 2,671 cycles) | `make test` (`top_flow_eight_flows`) |
| 4,096 new flows of 64-byte frames back to back (148.8 Mpps) | no loss | 4,096 of 4,096 frames out, p99.9 113 cycles | `make test` (`top_flow_new_4096`) |
| Every 64-byte frame alerts at 148.8 Mpps, host writes held | no loss, no wait on the alert DMA | 4,096 of 4,096 frames out, largest latency 137 cycles, 65 records written and 4,031 counted as dropped | `make test` (`top_alert_line_rate_ten`) |
| The same on two slices, over 256 flows | no loss, 1,200 cycles | 4,096 of 4,096 frames out, largest latency 108 cycles (p50 104), 65 records written and 4,031 counted as dropped | `make test` (`top_alert_line_rate`) |
| 64-byte frames at 148.8 Mpps over 64 cached flows, two slices | no loss, 1,200 cycles | 4,096 of 4,096 frames out, largest latency 106 cycles (p50 104) | `make test` (`top_rate_small`) |
| Jobs from the dispatcher, every slice free, carry reads | one every two cycles | 0.498 a cycle over ten slices, 0.495 over two | `make test` (`dispatch_random`, `dispatch_random_pnr`) |
| Twelve jumbo flows over ten slices | no loss | 96 of 96 frames out | `make test` (`top_flow_twelve_jumbos`) |
| Eight flows of 64-byte frames in turn at 148.8 Mpps, 4,096 frames, ten slices | largest latency 1,200 cycles, no growth | no frame lost, largest latency 152 cycles, p99.9 152 over the first 1,024 frames and 98 over the last 1,024, 384 of 384 alert records written | `make test` (`top_rate_min_eight`) |
| Eight flows of 9,216-byte frames in turn at line rate, 16 per flow, ten slices | no loss, latency within 2,291 scan cycles plus 1,200, no growth | 128 of 128 frames out, largest latency 2,405 cycles, p99.9 2,405 over the first and the last 32 frames | `make test` (`top_rate_jumbo_eight`) |
| Eight flows of sizes drawn uniformly from 64 to 9,216 bytes in turn at line rate, 256 frames, ten slices | no loss | 256 of 256 frames out, as the model (p50 2,204, largest 5,591 cycles) | `make test` (`top_rate_uniform_eight`) |
| 4,096 flows in DRAM, 8,192 minimum-size frames in random order at 148.8 Mpps, ten slices | no loss | 12,288 of 12,288 frames out, every verdict as the model, largest latency 315 cycles (p99.9 258); before the miss check cycle the largest was 321 cycles and the tracker took every packet at the offered 0.372 a cycle with a backlog of 37 at most | `make test` (`top_flow_dram_pass`) |
| Eight flows of 64-byte frames in turn at 148.8 Mpps, 16,384 frames, ten slices | largest latency 1,200 cycles, no growth | 16,384 of 16,384 frames out as the model, none lost, latency p50 98, p99.9 104, largest 153 cycles, p99.9 138 over the first 4,096 frames and 98 over the last 4,096, 1,536 of 1,536 alert records written; about 2.70 cycles a frame from the table load to the last frame out (RTL of commit 101d9ce) | `make rate` (`top_rate_min_eight_long`) |
| Lookups shed at the tracker's head, threshold lowered inside a DRAM stall, 2,048 returning flows, two slices | at least 976 | 1,248 (fail-open, counter 59) and 1,248 (fail-closed, counter 60), counters 25 and 26 at 0, and the 32 lookups parked on open reads leave tracked once the stall ends, so counter 40 is 6,144 in both | `make test` (`top_flow_head_shed_open`, `top_flow_head_shed_closed`) |
| Scan cycles less `max(1, ceil(L/4))`, over every packet of a run | constant | 43 cycles for every packet | `make test` (`top_*`, `slice_*`, `engine_*`) |
| One slice, 2,000 one-cell frames of 0 to 18 payload bytes, mixed and continued flows | one packet per scan time, one start slot later for a packet that continues the flow scanned last | 0.433 packets a cycle, one per scan time but for 67 starts one slot later behind the packet that saved their flow's carry, 32 in flight at most (0.440 before the chain handover was registered) | `make test` (`slice_short_rate`) |
| One slice, one flow alone, continued packets back to back: 60-byte frames, and 40 frames of 9,216 bytes | the rate the reference model predicts | 0.250 packets a cycle (4 cycles a packet, as the model), 1,999 starts one slot later; 91,718 cycles for the jumbos (2,293 a packet), 39 starts one slot later | `make test` (`slice_handover_rate_minimum`, `slice_handover_rate_jumbo`) |
| One slice, the same mix with two-cell frames, ending in 40 two-cell frames of 11 bytes, or in 60 three- or four-cell frames behind 54 to 242 header bytes, half of them with as many scan cycles as cells | one packet per scan time | no start slot missed: 0.361, 0.332 and 0.314 packets a cycle (2.77, 3.01 and 3.18 scan cycles a packet) | `make test` (`slice_short_rate_two_cells`, `_three_cells`, `_four_cells`) |
| Linked minimum-size packets through the release scheduler | 148.8 Mpps | 200 Mpps, one every two cycles | `make test` (`release_rate`) |
| 4,096 new flows of minimum-size packets, flow tracker alone | 2.69 cycles a packet (148.8 Mpps) | 1.88 cycles on an empty index, 2.13 with the record pool empty | `make test` (`flow_new_flows`, `flow_new_flows_full`) |
| Minimum-size packets of established flows whose records are all in DRAM, random order, DRAM at 60 cycles, flow tracker alone | 2.69 cycles a packet and 23 misses in flight | 2.40 cycles a packet, 32 misses in flight at the peak (8,192 packets over 7,000 flows at the `make pnr` size); at full size 2.67 cycles a packet and 32 misses in flight at the peak, 16,384 packets over 65,536 flows with 15,583 misses (RTL of commit 101d9ce) | `make test` (`flow_miss_rate`), `make rate` (`flow_miss_rate_long`) |
| Flow index placement, 1,000,000 live flows, five seeds | no displacement | no stash use, no displacement, fullest row 6 of 8 | `make test` (`test_placement.py`) |
| Chain step alone at full size (continuation RAM, compare, 16 ranges, select), ASAP7 slow corner, 2.5 ns | no negative slack | +37 ps by the estimate, on the current RTL | `make synth` (`chain_step`) |
| Units, synthesis estimate, 2.5 ns, under the port, hold and reset budgets of `syn/mgd.sdc` | no negative slack | not met. On the current RTL (every unit changed after commit db881ee): the alert DMA +107 ps, scan policy +186, dispatcher's job queue +4, parser +6, TriBiCa lookup at `ADDR_W` 14 +83, chain step +37, chain lane +50, scan lane +109, engine slice +1 and slice border +26 meet; the dispatcher (-22), scan engine (-49) and chain resolver (-23) miss. On the RTL of commit db881ee, unchanged since: the register block +71, table manager +24, verdict unit +84, TriBiCa lookup at `ADDR_W` 11 +183 and record pool +162 meet; the release scheduler (-501), completion (-715), egress (-352), packet buffer (-871), top glue (-413), flow tracker (-324 full, -341 `make pnr`) and its cache, tag rows, entry flags, C0 and glue (-435 to -1,217) miss | `make synth SYNTH_ONLY=...` |
| Full top and `make pnr` top | no negative slack | not synthesized on the current RTL; on commit db881ee -268 ps (`top`, egress beat queue to `egress_tdata`), -296 ps (`top_pnr`) and -286 ps (`top_pnr_kept`, DRAM write data) by the estimate | `make synth` (`top`, `top_pnr`, `top_pnr_kept`) |
| Units laid out on ASAP7, slow and fast corners, 2.5 ns, under the port, hold and reset budgets of `syn/mgd.sdc` | no negative slack, no DRC violation, every net routed | not met. `make pnr` was not run whole on this RTL. Runs laid out on the RTL they now hold, each with no DRC violation and no unrouted net: the scan policy at both sizes (+241.5 ps setup and +14.4 ps hold at WC, +368.9 and +4.6 at BC), the dispatcher's job queue (+105.2, +51.4, +288.9, +2.5), the parser at both sizes (+76.6, +52.7, +268.8, +7.7) and the chain resolver's records (+239.6, +30.2, +376.9, +3.4) meet; the scan engine misses hold by 3.7 ps at WC (+67.6 setup). Laid out on RTL that changed after the run: the dispatcher (-55.2 ps setup at WC at `make pnr` size, -290.8 ps at full size, hold met), chain lane 0 (+6.1, +31.9, +233.5, +14.3, before the lookups' seed registers), the verdict queue (+69.5 setup, -23.2 ps hold at BC). Every other run holds the figures of the earlier layouts listed in Known issues | `make pnr PNR_ONLY=...` |
| Routed netlists against their RTL | equivalent | every run above equivalent | `make pnr PNR_ONLY=...` |
| Routed units started from X, control outputs after reset | every control output known | the reset tests of the runs above pass | `make pnr PNR_ONLY=...` |
| Synthesized `make pnr` top, one top-level test, and a start from X | the test passes; every control output known after reset | on the netlist of commit db881ee (1,436,825 cells, engine slice kept): `flow_split_slices` passes from random register and macro values (119 of 119 frames, 7 alerts); from X every one of the 21 control outputs but `host_wlast` is known after reset, and `ingress_tready` rises 8,194 cycles after reset. `host_wlast` now has a reset, and the same check from X on the RTL of this landing passes in four-state simulation; the netlist has not been synthesized and run again | `make pnr PNR_ONLY=top_gate` |
| Table SRAM, one lane and epoch | reported | 42,814,208 bits full size, 4,796,416 `make pnr` | `make synth` (RAM bits), `test_compiler.py` |
| Formal proofs | proved | 15 proofs, 7 full; release order (two environments), dispatch order, epoch switch, slice epoch, the urgent-read bound (two environments) and the cache over two aging passes bounded at 17 and 22, 16, 17, 12, 20 and 28 cycles; the return slots' result order, age rows and pick bound at 4 slots proved in full (abc pdr, the pick bound with no fairness assumption), and the dropped range's overlap and hull rule by induction (`side_range`); 25 of 26 deliberate faults caught (F18 to F26 by the runs of `dv/formal/faults.py` when their proofs were written or changed). The four-state runs include the two-slice top from x with every checker on | `make formal` (`dv/formal/run.sh`, `dv/formal/faults.py`) |
| Line and branch coverage of `rtl/` | 90% | lines 99.6%, branches 99.1%, 37 of 37 cover points (`.ci/run` of commit f40d4c3) | `make ci` (`coverage-report`) |
| Mutants killed | all but at most 2 waived | 56 rows: 51 killed, 3 proved equivalent by eqy in the same run at reduced sizes (M034, M018, M026), 2 waived as equivalent, none open (`.ci/run` of commit f40d4c3) | `make ci` (`test`) |
| Murphi message and pipeline models | no error | no error, 3,249,680 and 533,180 states (models unchanged since) | `make model` |
| CI run | half an hour on 8 cores; within 120 minutes on 2 cores, under 100 with the other cores idle | 8 cores: 32 min 50 s (1,970 s) from a clean clone of commit f40d4c3, the machine otherwise idle (lint 277 s, elab 17 s, test 1,955 s, formal 1,044 s beside it), 241 tests passed and 1 known failure, mutants 51 killed, 3 proved, 2 waived. 2 cores: not run on this RTL; the last run (commit 29af4a9) took 80 min 51 s, and the 8-core test target has since grown from about 1,040 s to 1,955 s, so the 2-core run is likely past its limit | `.ci/run` |

The synthesis estimate is not sign-off, and the layout figures are those of
single units, not of the block (see `syn/results.rst`).

## Release status

This is not release 1.0. Every feature of the requirements is built, but
the sign-off and one target are not met:

- `make pnr` fails: several unit layouts still miss (the release
  scheduler, completion unit, egress, packet buffer and the top's glue on
  paths from an input straight to an output, twelve of the flow tracker's
  runs, the dispatcher and the scan engine), and more were not laid out
  again after their RTL changed.
- `make synth` fails: the full top and the `make pnr` top miss at their
  own outputs, and so do some units (see Measured results).
- No top-level assembly is made.
- The synthesized top has not been run again on this landing's RTL.
- The latency target is missed over eight flows (1,848 cycles against
  1,200).
- Release and dispatch order are proved only to a bounded depth, and the
  return slots' pick bound only at 4 slots.

See the known issues below for each, with its figure and the make target
that measured it.

## Known issues

- Layout under the budgets of `syn/mgd.sdc` (`make pnr`): `make pnr` was
  not run whole on this RTL, and fails. Past 40,000 cells the block is laid
  out unit by unit at the `make pnr` sizes, as `tools/tools.mk` lists; the
  chain resolver in its four lanes (`chain_lane`, `chain_lane_1` to
  `chain_lane_3`) and its records, since the resolver holds no register of
  its own. Runs that miss on this RTL: the dispatcher (-55.2 ps of setup at
  WC at `make pnr` size, -290.8 ps at full size, its output registers under
  a clock tree of 400 to 600 ps on a die set by its RAM macros; laid out
  before its ports were made to open in the cycle of the order tables'
  sweep), the scan engine (-3.7 ps of hold at WC, `table_write` into
  `short1_write_data_q`; with a larger hold margin it met hold and missed
  setup by 3.2 ps) and the verdict queue (-23.2 ps of hold at BC, its data
  input into the RAM macro, where hold repair stopped at its buffer cap).
  Runs not laid out again since their RTL changed: chain lane 0 (met,
  +6.1 ps setup at WC, before the TriBiCa lookup's seed registers), chain
  lanes 1 to 3, the full-size chain step on its new 1,140 x 1,096 um die,
  the scan lane (hold -10.1 ps at BC before), the TriBiCa lookup at
  `ADDR_W` 14, the carry pacer (-7.4 ps before), the alert DMA at both
  sizes (met before; one flag gained a reset). Runs whose RTL is unchanged
  and whose earlier layouts miss on paths from an input straight to an
  output: the release scheduler, completion unit and egress at both sizes,
  the packet buffer, the top's glue and twelve of the flow tracker's
  seventeen runs (worst -1,550.1 ps at WC, C0); their registers, and those
  of `mgd_flow_cache` and `mgd_flow_tracker` themselves, need either
  registered unit outputs or a layout of the whole tracker, which did not
  finish within the machine's memory beside other work. The units that meet
  on unchanged RTL are the reset synchronizer, table manager and register
  block at both sizes, the TriBiCa lookup at `ADDR_W` 11, the verdict unit
  and the tracker's descriptor queue, table sweep, index skid, output queue
  and record pool.
- Synthesis estimate (`make synth`): the dispatcher misses by 22 ps (its
  input queue's head register also drives the order tables), the scan
  engine by 49 ps (a lane's chunk hit through the chunk-start gate to
  `detect`) and the chain resolver by 23 ps (the records' carry bytes to
  `carry`). The release scheduler, completion unit, egress, packet buffer,
  the top's glue and the flow tracker still miss on paths from an input
  straight to an output or from a FIFO's read select to an output. The
  three tops were not synthesized on the current RTL.
- No top-level assembly of the laid-out units is made, so the block-level
  budgets are assumed, never timed: 300 ps for every wire between units,
  60 ps of clock skew between two units on hold (30 ps of uncertainty at
  each end), and 700 ps for the reset tree from the synchronizer's output
  register to every unit's `rst_n`. Recovery and removal are timed inside
  every unit's layout from its `rst_n` port.
- The top-level netlist checks of `make pnr` (`top_gate`) ran on the
  synthesized `make pnr` top of commit db881ee only: the test passes from
  random register and macro values in four-state simulation (1,415 s,
  2.9 GB), and the reset check from X (`dv/gate/tb_gate_top.sv`, 71 s,
  3.4 GB) failed on `host_wlast`, which had no reset. That flag is reset now
  and the check passes on the RTL, but the netlist was not synthesized and
  checked again. Verilator's two-state build of the 1.4-million-cell netlist
  does not fit in the machine's memory.
- The two-slice top runs from x in four-state simulation with every
  register and RAM word at x and every checker on (`top_flow_header_mix`,
  384 frames, in `make formal`), and passes. The unit tests of `make test`
  start from random two-state values. Before the fixes of this release the
  same run showed the flow cache's tag rows read at unknown addresses from
  the first cycle after reset, C1's last array read at an unknown address
  for untracked packets, an unknown predecessor beside `pred_valid` at 0
  that the release scheduler and the dispatcher's order list used as a RAM
  address, and unknown unused fields pushed into the scan feeder's and the
  completion unit's queues.
- The chain lane's carry and saved-carry flags are reset, and its
  gate-level reset test counts them as control outputs. State numbers,
  chunk IDs and other pure data stay without reset. The start carries of
  `mgd_chain_records` come from delay-line data and are unknown after
  reset; they are read only with a packet's first meta.
- In four-state runs from x in Poppy of the flow unit tests
  `flow_dram_errors`, `flow_evict_remiss`, `flow_stash`,
  `flow_sweep_lock_install`, `flow_held_behind_miss`, `flow_overload` and
  `flow_random`, the cache checker's `a_no_evict_in_flight` or
  `a_takeover_idle` fails (1,424, 300, 136, 1, 384, 400 and 982 times)
  although the test passes, and no other assertion fails, and it fails the same way on the RTL before the read enables of
  the tag rows were qualified (`flow_stash`, 136 times). A probe of the
  signals the assertion reads (in-flight count, C1's entry, the late write
  and the open-miss bit) showed them known and not owned at each failing
  takeover of `flow_stash`, and Verilator passes the same cases, so the
  cause (checker or simulator) was not found. These runs are not in the
  suite. `flow_basic`, `flow_sweep_free`, `flow_random_aging`,
  `flow_random_small` and `flow_reject_limit` run from x with no assertion
  failing.
- A run of packets of 4 bytes or less at one a cycle fills the slice's 32
  places, and the slice then waits for verdicts (found by reasoning).
- A slice reads one buffer cell a cycle, so a frame with more cells than
  scan cycles (a few payload bytes ending past the first cell, such as 3
  bytes at offset 62) starts at one cell a cycle rather than one per scan
  time. This is the specification's limit, and no test runs such frames
  back to back.
- The case of the review row on shedding at an earlier candidate cannot
  be forced at the top level, because the twin record is cached again by
  the flow's own lookups before the threshold is passed
  (`top_flow_shed_order_open` and `top_flow_shed_order_closed` reach only
  the later shedding), so it is covered by the unit test
  `flow_overload_candidate` only.
- The table sweep frees at most one index entry every
  `FLOW_SWEEP_INTERVAL` cycles (plus about five), only records the context
  cache has let go of, and none while its 128-entry free list is full, so
  after many flows go idle at once a new flow can still displace an idle
  one. Idle flows in the stash are freed only after moving to a row. The
  last-seen times are an on-chip array of 1,048,576 by 24 bits.
- Flow tracker limits found by reasoning or by the Murphi models, not seen
  in tests: a lookup waiting in I2 holds every later lookup, and a sweep's
  row lock can hold a lookup in I1 while the install ahead waits for a way.
  A packet passes untracked after a fourth false match, unordered against
  its flow (the specification's limit, counted in `FLOW_COLLISIONS`). The
  per-entry state other than valid bits and tags is about 120,000 flops,
  which C0 and C1 write a cycle late from registers. The generation is
  among them, not in the tag row RAM as the architecture places it,
  because C1's restart of a timed-out or untrusted flow changes it.
  The stale-record bits are a RAM of 1,048,576 by 1 bit with no reset,
  which is safe only because a record reaches DRAM through a write-back
  alone (argued, not proved).
- At 64 slots, order and progress through false matches rest on the bound
  checker's assertions and the unit tests (`flow_held_behind_miss`,
  `flow_held_behind_miss_slow`, `flow_held_behind_miss_busy`,
  `flow_return_burst`, `flow_pick_fair`). The proofs cover 4 slots, and no
  Murphi model has the return slots. The return slots and their age matrix
  cost about 5,200 registers at full size.
- The return slots offer the waiting lookups in turn, from the slot after
  the last one picked. The pick bound (a waiting lookup that may go back
  is offered within 2 x `RETURN_SLOTS` cycles) is proved in full at 4
  slots, with 1-bit rows and fingerprints and no fairness assumption, and
  at 64 slots rests on the checker's assertion (`flow_pick_fair`,
  `top_flow_equal_seeds`). On traffic where most lookups false-match (one
  value in all three flow seeds, 24 groups of four flows on one row and
  fingerprint), the turn order costs the tracker about 3% of its rate
  against the lowest-slot-first pick (5.10 to 5.16 cycles a packet in
  `flow_pick_fair`, against 4.85 to 5.04) and holds about 1.7 times as
  many lookups.
- The dropped range of a flow grows to the hull of every segment the flow
  dropped, and is replaced by the latest segment alone only once the hull
  would reach 2^31 bytes. A TCP receiver never acknowledges past a dropped
  segment, so a sender cannot move on past it, but a flow that keeps
  sending far beyond its first drop (or jumps by about 2^31) and drops
  again gets a hull that also drops its later in-order data
  (`top_flow_header_mix`, frame 371). The range is cleared only when the
  flow restarts (timeout or DRAM error) or its record is given back.
- Latency over eight flows misses the 1,200-cycle target: 1,848 cycles at
  the 99.9th percentile (p50 419) for IMIX at 100 Gb/s over eight flows
  with the DRAM model at 150 ns (`make test`, `top_imix_8_latency`, a known
  failure), against 641 cycles over 1,024 flows. One packet per flow in
  scan caps a flow near 12.8 Gb/s (design review DR-11), so a flow that
  bursts queues behind itself. The requirement fixes one packet per flow in
  scan.
- The table SRAM is 42.8 Mbit per lane and epoch, about 428 MB for the
  full-size block, above the architecture's estimate of about 300 MB. The
  TriBiCa levels and low slots of the pair and output detectors cost more
  than their items. Images are about three times larger than before
  (1,377,104 bytes at `make pnr`, 11,260,752 at full size).
- Fixed widths of the step still reject some legal 8,192-signature sets, as
  the interface specification's Limits section states: 33 unrelated parents
  on one key, the runs of 0x90 of 4 to 36 bytes, and sets whose flattened
  output or suffix keys exceed the detectors (for example `EVIL` in every
  second chunk of 8,191 signatures of 128 bytes needs 131,057 output keys).
- The packet buffer now holds a frame start while its six emptiest banks
  hold fewer than 148 free cells, so with cells spread evenly starts wait
  below about 197 free cells rather than 145.
- The Murphi message model leaves out drop-flow, the dropped range,
  generations and liveness, so that it finishes within five minutes, and
  the pipeline model has no index. Its table sweep reads the record from
  DRAM, while the RTL takes the idle time from an on-chip last-seen array.
  Its cases FT-25 to FT-27 have unit tests. Neither model covers the tag
  row RAM, the overload policy at the tracker's head, the stale records,
  the return slots or the admission credit.
- `make formal` proves release and dispatch order, the epoch switch, the
  slice's epoch stamping, the 11-cycle urgent-read bound and the cache's
  ownership rule over two aging passes only to bounded depths (17 and 22,
  16, 17, 12, 20 and 28 cycles), the carry-acknowledge bound at two slices only, and
  both cache proofs with the aging sweep stepping every 2 cycles instead of
  64. The release proof does not reach the third release of a four-packet
  chain that leaves entirely through the hand-off queue (its notice comes in
  cycle 18), which `release_chain` reaches only for one flow alone on head
  cells 0 to 3, and the epoch proof holds its two-load chain with no cycle
  to spare. One of its 17 deliberate faults is not caught (carry writes drained
  in a fixed order, which meets the specified bound under the carry pacer).
  A victim choice that treats every way as idle (F12) is caught only past
  the default time-out of `dv/formal/faults.py` (971 s against 600 s),
  because the cache's registered entry writes doubled its trace.
- M034, M018 and M026 survive their tests and are proved equivalent by
  eqy at reduced sizes that keep each mutated line with the logic that
  feeds and reads it (the verification document says why each size holds
  its line), not at full size. The mutant runner counts them only when
  their proofs pass again in the same run. A mutant is built on its test's
  build, whose C++ is joined into eight files of fast and eight of slow
  code, and a mutant that changes a module's header compiles all sixteen
  again. Keeping the base build's headers and building without
  Verilator's DFG optimizer were tried to cut that cost, and gave a false
  survivor (M039), so they are not used.
  M007, M023, M028, M032 and M056 left the table because
  their faults do not build on any line that does their job today (see the
  table's header note).
- Alerts: one record takes about 10 cycles to write, and a longer run of
  alerts than the 64-record queue absorbs is dropped and counted (counter
  54). A write response left from before a reset is ignored only if no new
  record is in flight.
- The drop-flow counter's adder at the top is not hit with two pulses in one
  cycle by any test; the register block's input is (`regs_*`).
- No test reaches the reset `OVERLOAD_THRESHOLD` of 7,168 cells under a
  slow DRAM. In `flow_dram_slow` the buffer held at most 1,629 cells with
  the DRAM at 400 ns and 5,568 at 1 us, so `top_dram_slow_open` and
  `_closed` write the threshold to 1,024 cells. There the policy took 1,081
  packets fail-open (544 at arrival, 537 at the tracker's head) and 874
  fail-closed (389 and 485).
- With `+account_policy`, `FLOW_NEW` (counter 45) is checked only as a
  range, from the model's count less the packets shed at the tracker's head
  up to the model's count, because a new flow shed there gets no record.
- CI's time: the 8-core run took 32 min 50 s on commit f40d4c3, past the
  half-hour aim, and the 2-core run was not made on this RTL. Its last run
  took 80 min 51 s, when the 8-core test target took about 1,040 s against
  1,955 s now, so it is likely past the 100-minute aim and may be past the
  120-minute limit. The largest costs are the builds of the two top-level
  testbenches and the long two-slice top-level cases.
