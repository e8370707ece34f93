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
the RTL of commit 101d9ce. Every test of `make test` below passed its bound
again in the `.ci/run` of commit dcb2e37 (237 tests, 246 reference-model
tests), but the figures it printed were not read again.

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
| Chain step alone at full size (continuation RAM, compare, 16 ranges, select), ASAP7 slow corner, 2.5 ns | no negative slack | +445 ps by the estimate, +597 ps with ideal clocks | `make synth` (`chain_step`) |
| Units, synthesis estimate, 2.5 ns | no negative slack | every unit meets by the estimate: engine slice +16 ps, dispatcher +3 ps (+25 ps with ideal clocks), packet buffer +47 ps, egress +571 ps, flow tracker +65 ps at full size (+12 ps with ideal clocks) and +1 ps at the `make pnr` sizes, where it misses with ideal clocks, -184 ps (RTL of commit 1cab8e0), in I1's search into the tag rows' read address | `make synth` |
| Full top with the flow tracker, ten slices, engine slice kept | no negative slack | -284 ps by the estimate, at the block's output ports under the new budgets (DRAM write data, egress data), -225 ps inside (the parser's header walk); -608 ps with ideal clocks (the header walk, then the job bus into every slice's feeder at -467 ps); RTL of commit 754c4f0 | `make synth` (`top`) |
| Engine slice at full size between its neighbours' registers, border paths timed whole | no negative slack | every border path meets: +5 ps by the estimate for the whole run (its latest path inside the slice), and with ideal clocks +357 ps from the input registers and +900 ps into the output registers; one slice, so the ten-slice fan-out of the shared buses is not in it; RTL of commit d1e4b50 | `make synth` (`slice_border`) |
| `make pnr` top with the flow tracker, two slices | no negative slack | +2 ps by the estimate, -297 ps with ideal clocks (the flow tracker's C1 entry register into the lookup array's write data, the parser's header walk at -269 ps), RTL of commit d1e4b50; with the engine slice kept (`top_pnr_kept`) -14 ps and -520 ps, in the tracker's parking links | `make synth` (`top_pnr`, `top_pnr_kept`) |
| Units laid out on ASAP7, slow and fast corners, 2.5 ns | no negative slack, no DRC violation, every net routed | under the earlier port budgets of 500 ps each way, 30 of 30 finished runs meet setup and hold at both corners with no DRC violation and no unrouted net: 13 units at full size, the reset synchronizer, and 16 at `make pnr` sizes, the verdict unit (RTL of commit 2d312af), on the RTL of commit ee0912c the packet buffer, scan engine, chain lane, alert DMA, egress and the flow tracker's descriptor queue, the carry pacer on that of commit 6a0e175 (its queue on a RAM, on a die set for the macro), and on the RTL of commit d1e4b50 the dispatcher, release scheduler, scan policy (on a 40 um die set for its 1,034 pins), the engine slice's verdict queue, table manager, completion, register block and parser (+190.7 ps setup and +2.9 ps hold at worst at `make pnr` sizes); the chain resolver at `make pnr` sizes did not finish in two layouts on the RTL of commit 2d312af (worst setup -3,776 ps after placement with the macro placer alone; with its continuation RAMs placed together -2,351 ps after placement, -1,182 ps after repair with the clock tree and -665.2 ps routed with no DRC violation or unrouted net, hold met; equivalence and reset checks not run); the flow tracker at `make pnr` sizes, unit by unit on the RTL of commit d1e4b50 (the index, parking lists and entry flags on that of commit ef2e960): 13 of 13 runs routed, every one meeting setup and hold at both corners with no DRC violation or unrouted net (+79.5 ps setup and +14.0 ps hold at worst); C0 with its context arrays, the record pool and the tracker's glue not laid out (runs `flow_c0`, `flow_pool`, `flow_glue`); under the new port budgets (2,000 ps out, 800 ps in): register block, reset synchronizer, table manager, TriBiCa lookup at `ADDR_W` 11, index skid and verdict unit meet (+60.6 ps setup and +11.4 ps hold at worst), the tag rows miss setup (-812.8 ps at WC), the alert DMA and the chain lane stopped at detailed routing under an address-space cap, the entry flags stopped with a router short; the chain resolver's own logic meets under the earlier budgets (+1,038.5 ps) | `make pnr` |
| Routed netlists against their RTL | equivalent | 30 of 30 equivalent, and 13 of 13 routed runs of the flow tracker's sub-units | `make pnr` |
| Routed units started from X, control outputs after reset | every control output known | 19 of 19 tested: scan policy (full and `make pnr` sizes), egress (full and `make pnr` sizes), release scheduler, packet buffer, chain lane, scan engine, verdict unit, dispatcher, alert DMA, descriptor queue, carry pacer, and on the RTL of commit d1e4b50 the reset synchronizer, the engine slice's verdict queue, register block, table manager (each of its seeds and port ranges), parser and completion unit; 12 of 12 routed runs of the flow tracker's sub-units; the chain lane's test now also checks the flags of its carries, which are now reset, and passes on the RTL from x but has not run on a netlist since; the chain resolver's own logic passes on its routed netlist; the register block, reset synchronizer, table manager, index skid and verdict unit pass again on their layouts under the new budgets; the entry flags pass on their synthesized and routed netlists (160,130 cells before layout, RTL of commit 101d9ce), run by `tools/gate_poppy.sh` outside `make pnr`; the scan engine, flow index and aging sweep tests now also check the job pop, urgent read flag, queued valid and aging pointer, and pass on the RTL from x but have not run on a netlist since | `make pnr` |
| One top-level test on the synthesized `make pnr` top | passes | passes on the RTL of commit 101d9ce (1,341,223 cells, engine slice kept) in Poppy's four-state simulator with every register and macro word started at a random value (seed 45): 119 of 119 frames matched and 7 alerts checked in 1,518 s at 2.8 GB. Verilator's two-state build of the netlist does not fit in 11 GB, and neither did Poppy's Verilator-compatible build; a start from x stopped at the tag stage's unknown read valid on the RTL of commit d1e4b50 | `make pnr PNR_ONLY=top_gate` |
| Table SRAM, one lane and epoch | reported | 42,814,208 bits full size, 4,796,416 `make pnr` | `make synth` (RAM bits), `test_compiler.py` |
| Formal proofs | proved | 14 proofs, 6 full; release order (two environments), dispatch order, epoch switch, slice epoch, the urgent-read bound (two environments) and the cache over two aging passes bounded at 17 and 22, 16, 17, 12, 20 and 28 cycles; the return slots' result order and age rows at 4 slots and their pick bound at 3 slots proved in full (abc pdr); 21 of 22 deliberate faults caught (F18 to F22 of the return slots by the runs of `dv/formal/faults.py` when the proofs were written). The four-state runs include the two-slice top from x with every checker on | `make formal` (`dv/formal/run.sh`, `dv/formal/faults.py`) |
| Line and branch coverage of `rtl/` | 90% | lines 99.5%, branches 99.1%, 37 of 37 cover points (Verilator coverage points from 224 passed tests, `.ci/run` of commit dcb2e37) | `make ci` (`coverage-report`) |
| Mutants killed | all but at most 2 waived | 56 rows: 51 killed, 3 proved equivalent by eqy in the same run at reduced sizes (M034, M018, M026), 2 waived as equivalent, none open (`.ci/run` of commit dcb2e37) | `make ci` (`test`) |
| Murphi message and pipeline models | no error | no error, 3,249,680 and 533,180 states (models unchanged since) | `make model` |
| CI run on 8 cores | half an hour; within 120 minutes on 2 cores, under 100 with the other cores idle | 51 min 24 s (3,084 s) from a clean clone of commit dcb2e37 with nothing else running (lint 456 s, elab 25 s, test 3,068 s, formal 1,117 s beside it), about 400 CPU minutes by the kernel's busy-time counters of all cores over the run; on 2 cores (`taskset -c 0,1`, commit 4257281, other cores idle) stopped unfinished after 59 minutes and 118 CPU minutes (see Known issues) | `.ci/run` |

The synthesis estimate is not sign-off, and the layout figures are those of
single units, not of the block (see `syn/results.rst`).

## Release status

This is not release 1.0. Every feature of the requirements is built, but
the sign-off is not met:

- Most units have not been laid out under the port budgets that leave the
  wire between units 300 ps, and the synthesis survey shows most of them
  missing at outputs that are not registered. Of the units laid out under
  them, the flow cache's tag rows miss setup, and the alert DMA and the
  flow tracker's entry flags did not finish.
- The chain resolver has no layout on the current RTL. Its lanes stopped
  at detailed routing for lack of memory, and only its own logic meets.
- The full top misses 2.5 ns by the estimate (-284 ps at its own output
  ports, -225 ps inside, in the parser's header walk) and with ideal clocks
  (-608 ps), and the flow tracker at the `make pnr` sizes misses with
  ideal clocks (-184 ps).
- Several new modules have layout runs that were not made, and a few
  registers of the engine slice and the flow cache lie in no layout run.
- The synthesized top passes its top-level test only from random values,
  and has not been run again on the RTL whose runs from x pass.
- Release and dispatch order are proved only to a bounded depth, and the
  return slots' pick bound only at 3 slots.
- CI is not shown to finish within its limits on a machine of 2 cores.

See the known issues below for each, with its figure and the make target
that measured it.

## Known issues

- The flow tracker at the `make pnr` sizes meets 2.5 ns by the synthesis
  estimate (+1 ps) but misses with ideal clocks by 184 ps (`make synth
  SYNTH_ONLY=flow_tracker_pnr`, RTL of commit 1cab8e0), in I1's search
  into the tag rows' read address, which are flops at that size. The new
  head registers of the drain queue miss by 28 ps there, from I2's result
  through C0's decision. At full size it meets by the estimate (+65 ps) and
  with ideal clocks (+12 ps, `make synth SYNTH_ONLY=flow_tracker`, same
  RTL), where the pop of the parking lists (-252 ps before) and C0's
  decision from the displaced record (-255 ps before) are no longer among
  the 200 listed endpoints. Paths that a change does not touch have moved
  by more than 200 ps between runs, so a single run does not settle a
  slack (see Synthesis results, Misses).
- The full top, with the engine slice kept, misses 2.5 ns by the estimate
  by 284 ps and with ideal clocks by 608 ps (`make synth SYNTH_ONLY=top`,
  RTL of commit 754c4f0, 5,696,309 cells, 1,351 s, 4,493 MB). By the
  estimate the worst paths end at the block's own output ports, which the
  new port budgets give 500 ps after the clock: the DRAM write data from
  the flow tracker's beat register through its select (-284 ps) and the
  egress data from the egress beat queue's read select (-282 ps). Inside
  the block the parser's header walk misses by 225 ps (`walk_word_s1`
  from the capture's frame tags, and `walk_state` into the L4 stage's
  descriptor), and the flow tracker's I1 op register into the tag rows'
  read address and I2's result into C1's set generation by about 216 ps.
  At the kept slice's border the chain resolver's `carry_valid` misses by
  17 ps and the verdict unit's `verdict_unrecorded` by 1 ps. With ideal
  clocks the header walk leads (-608 ps), then the job bus from the
  dispatcher's new output register into every slice's feeder, whose saved
  sequence number compare it feeds (-467 ps). Since the last run on the RTL
  of commit d1e4b50 (-33 ps and -266 ps, under the earlier port budgets)
  the table manager gives each slice a registered copy of the epoch state,
  the dispatcher drives the job bus from an output register, the top sums
  the slices' unrecorded events over three registered stages and the
  packet buffer's free counts take the writer's take directly (see
  Synthesis results, Pipelined top paths). None of the four named paths of
  that run is among the worst now. A split of the header walk with a third
  window slot moved the miss into the IP stage (-415 ps) and was not kept.
  The two `make pnr` tops (RTL of commit b9bf67b, before the new budgets
  were merged) meet by the estimate (+1 ps and, with the slice kept,
  +85 ps) and miss with ideal clocks (-446 ps and -227 ps), worst from the
  flow tracker's displaced record register.
- The new port budgets (output plus input delay at least the period plus
  300 ps) are not met by several outputs of the top's units, in synthesis
  at the `make pnr` sizes on the RTL of commit 101d9ce: combinational
  paths from input to output in the scan policy (`desc` to `fate`,
  -620 ps), the release scheduler (`slice_verdict_valid` to
  `slice_verdict_ready`, -415 ps), the completion unit (`direct_valid` to
  `completion`, -541 ps), egress (`egress_link_next` to `egress_link_cell`,
  -356 ps) and the packet buffer (`read_cell` to `read_ready`, -615 ps),
  and FIFO read selects in front of the parser's `desc` (-188 ps by the
  estimate), the completion unit's `release_direct` (-215 ps) and egress
  (-65 ps). These outputs are not registered yet. The dispatcher's `job`
  output (-243 ps by the estimate) now comes from a register.
- Layout (`make pnr`, unit by unit) under the port budgets of
  `syn/mgd.sdc`, 2,000 ps of output delay and 800 ps of input delay, so
  that the two ends of a connection leave the wire 300 ps (the
  architecture's budget row on timing sign-off). Under these budgets the
  register block (RTL of commit 47bc649), the reset synchronizer, table
  manager, the TriBiCa lookup at `ADDR_W` 11, the tracker's index skid and
  the verdict unit (RTL of commit 517ebb7) meet setup and hold at both
  corners with no DRC violation and no unrouted net, equivalent to their
  RTL, with their reset tests passed. The table manager and the verdict
  unit changed after those runs (the slices' epoch copies, and the
  verdict unit's flag resets) and were not laid out again. The flow
  cache's tag rows miss setup by 812.8 ps at WC on a path from an input
  to an output (`carry_lookup_record` to `carry_read_ok`), the alert DMA
  stopped at detailed routing because the router could not allocate its
  grid under an 8 GB address-space cap, and the entry flags stopped with
  one router short among their dense pins (RTL of commit 32e3d69). Every
  other unit was laid out only under the earlier budgets of 500 ps each
  way (the figures of Synthesis results, Layout results), and the
  synthesis survey under the new budgets (Synthesis results, Port survey)
  shows most of them missing at outputs that are not registered. Units
  with large RAM macros still count their port delays from the clock at
  their registers (`syn/mgd_tree.sdc`). The new modules of this release,
  the top's own logic (`top_glue`), the dispatcher's job queue
  (`dispatch_jobs_pnr`) and the flow tracker's C0, record pool and glue
  (`flow_c0`, `flow_pool`, `flow_glue`), have layout runs in `make pnr`
  that were not made, the engine slice's in-flight count, epoch use counts
  and job credit register (19 registers) and two counter registers of the
  flow cache (`collisions_owed_q`, `set_full_counted_q`) are in no run, and
  no top-level assembly of the laid-out units is made. The RAM macros are
  abstracts scaled from the ASAP7 fakeram.
- The flow tracker at `make pnr` sizes (413,361 cells) is too large to lay
  out whole on this machine, so it is laid out unit by unit, one run for
  each module instance, with the context cache split into its five
  sub-units (`make pnr PNR_ONLY=flow_<unit>`, RTL of commit d1e4b50, see
  Synthesis results, Flow tracker). All 13 runs are routed and meet
  setup and hold at both corners with no DRC violation and no unrouted
  net, each is equivalent to its RTL, and all but the entry flags pass a
  reset test from X on their routed netlist. The entry flags' test
  passes on their synthesized netlist and on the routed netlist of a new
  layout of the same RTL, run by hand with `tools/gate_poppy.sh`.
  Two needed a second run. The aging sweep missed setup by 292.2 ps on a
  503 um die set by its 17,488 port bits, and met once the pins of the
  cache's sub-units were placed on two layers each way, one track apart
  (`pnr/config.mk`). The parking lists stopped at the floorplan, because
  their RAM did not fit the default core. The entry flags (160,130 cells,
  224,116 in layout) were laid out last and meet (+438.7 ps of setup at
  WC, hold +39.2 ps at BC). C0's decision (about
  2,000 cells) with its five context arrays, the index's record pool and
  the tracker's glue (the skid's input select and two registers) are now
  modules of their own with runs in `make pnr` (`flow_c0`, `flow_pool`,
  `flow_glue`), but none of the three has been laid out. Paths between the units are timed only in halves, against the
  port budgets. The index, tag rows and parking lists changed after
  these layouts (the tag stage's head set and the parking links written a
  cycle after C0). The index and the parking lists were laid out again on
  the RTL of commit ef2e960 and meet (+629.6 ps and +734.0 ps of setup at
  WC, reset tests from X passed). The tag rows, laid out again under the
  new port budgets, miss setup (see the item above).
- The chain resolver has no layout on the current RTL. The handover of a
  continued flow now passes a register, so no path runs from one lane's
  RAM into another lane's step, and a packet that continues the flow
  scanned last in the same slice starts one cycle later. The resolver's
  own logic is a module of its own (`mgd_chain_records`) and meets in
  layout under the earlier port budgets (+1,038.5 ps of setup at WC,
  +22.8 ps of hold at BC, equivalent, reset test passed, `make pnr
  PNR_ONLY=chain_records`, RTL of commit b542134). The chain lane's layout
  (54,839 cells, +3 ps by its synthesis estimate, RTL of commit b2fabd6)
  stopped at the start of detailed routing, because the router could not
  allocate its grid under a 10 GB address-space cap, so the lanes have no
  layout figure, and the lane's reset test has not run on a netlist since
  its carry flags were reset. The whole resolver was not laid out again.
  Its best figure stays that of the layout before the register, -665.2 ps
  of setup at WC (RTL of commit 2d312af). `mgd_chain_records` also rotates
  the saved lanes into the start states from its inputs straight to its
  outputs, which the new port budgets cannot meet. The rotation would have
  to move into the lanes.
- `tb_top_gate`, the top-level test on the synthesized `make pnr` top,
  passes only from random register and macro values, on the RTL of commit
  101d9ce. It runs in Poppy's four-state simulator, because Verilator's
  two-state build of the 1,341,223-cell netlist does not fit in the
  machine's memory (an estimated 14 GB from the entry flags' build), and
  Poppy's own Verilator-compatible build stopped for memory too. A run of
  the netlist from x, on the RTL of commit d1e4b50, saw `egress_tvalid`
  unknown 333 cycles after the table load. The RTL causes of that x (the
  tag rows read at unknown addresses, and the tag stage's behind register
  taking such a row as valid) are fixed, and the two-slice top now runs
  from x with every checker on (next item), but the netlist has not been
  synthesized and run again on the fixed RTL.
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
- With the port budgets of `syn/mgd.sdc` raised to a sum of the period
  plus 300 ps, a synthesis survey of the flow tracker's units at the `make
  pnr` sizes (synthesis estimate, RTL of commit 101d9ce) finds ports that
  miss in most of them. The worst are combinational paths between units
  of the tracker, which the unit-by-unit layout times in two halves: the
  pending-write and miss queries of the DRAM side (`busy_query` to
  `busy_result`, -845 ps), C1's outputs from the entry flags (-862 ps),
  the tag rows' carry lookup (-871 ps), the index's sweep handshake
  (-865 ps), the return slots' `i1_slot` to `i1_before` (-768 ps), the
  aging sweep's strobes (-745 ps), the side path's counter pulses and
  range flags (-797 ps), the parking lists' `drain_done` and
  `dram_fill_take` (-414 ps), the hash stage's ready (-345 ps) and the
  sweep's `flow_sweep_interval` input (-100 ps). None of these outputs has
  been registered yet. Most are same-cycle handshakes between C0 and its
  neighbours, so a register there moves a decision by a cycle.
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
- Order and progress through false matches rest on the bound checker's
  assertions and the unit tests (`flow_held_behind_miss`,
  `flow_held_behind_miss_slow`, `flow_held_behind_miss_busy`,
  `flow_return_burst`), not on a proof or a model. The return slots and
  their age matrix cost 5,222 registers at full size.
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
  build, and a mutant that changes a module's header compiles the whole
  model again. Keeping the base build's headers and building without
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
- CI is over its half-hour aim on 8 cores (51 min 24 s from a clean clone
  of commit dcb2e37) and is not shown to finish within 100 minutes on a
  machine of 2 cores.
  `taskset -c 0,1 .ci/run` from a clean clone of commit 101d9ce, with the
  other six cores idle, passed in 87 min 12 s (173 CPU minutes). This
  release adds the handover, return-slot, overload and sink cases, two
  proofs and a four-state top-level run. The same measurement from a clean
  clone of commit 4257281 (the RTL and checks of this release; only the
  README changed after it), with the other six cores idle, was stopped
  after 59 minutes to leave time for the 8-core run: lint (357 s),
  elab (42 s) and formal (1,540 s) had passed, and the test target had
  built its largest testbenches (the ten-slice top in 1,490 s, the
  two-slice top in 932 s, the engine in 693 s), both case generators and
  14 of its about 280 tests and mutants, with no failure, using 118 CPU
  minutes. At that pace it would not finish within 100 minutes, and
  likely not within CI's 120-minute limit. The mutant proofs now run at reduced sizes and lint
  and formal take one process a core, but no test case was shortened. The
  largest costs are the builds of the two top-level testbenches, the
  engine mutants M019 and M022, whose builds compile the whole engine
  testbench again (427 s and 345 s on two cores), and the long two-slice
  top-level cases.
