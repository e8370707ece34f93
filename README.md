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
  write is acknowledged, and late binding of packets to the least-loaded
  slice. The fate of an unscanned packet is kept by head cell, so it stays
  with its packet when the flow tracker reorders packets of different flows.
- Engine slices (10 at full size) on the rebuilt matching tables: four
  positions a cycle, TriBiCa chunk, short, pair, suffix and output
  detectors, the one-cycle chain step with its continuation RAM and 16
  ranges, flattened output lists with the rule inline, 23 events per lane
  a cycle all qualified in that cycle, 16 recorded events and exact counts,
  carry with a valid-byte count and tag checks. A slice keeps 32 packets
  between scan start and verdict and forwards its own carry, with no
  bubble, to a job that continues the flow it scanned last. Scan time
  depends on payload length alone.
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
  publishing the producer index after the write responses, with interrupt
  coalescing by count and by time and counts of records dropped on a full
  ring, a full queue or a write error.
- AXI4-Lite registers, 64-bit counters per port, per action, per statistics
  group and for every drop, scan profile register and a level interrupt.
- Flow tracker between the scan policy and the dispatcher: flow index of two
  banks of rows of eight with a 64-entry stash and a record pool, refilled
  by a table sweep that frees flows idle past `FLOW_TIMEOUT` and moves stash
  entries into freed row entries, cleared after reset before ingress opens,
  4,096-entry write-back context cache with its tags in a set-indexed row
  RAM read a cycle ahead (cleared after reset with the index) and an aging
  sweep, overload at the tracker's head (a miss or new flow leaves untracked
  with the overload fate while the buffer is past its threshold), 32 outstanding
  DRAM misses with reordered responses, joined misses, 64 write-backs in
  flight with a re-miss of the same record waiting for its response, DRAM
  error responses counted and the flow restarted (also on the next miss of
  a record whose write-back failed), TCP sequence cases, carry, drop-flow and dropped range
  at completion, per-flow order kept through fingerprint false matches. The
  DRAM master carries every record read and write-back.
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
SymbiYosys proofs of `dv/formal` and a four-state run of each proven unit's
test, as the formal verification document describes. `make model` runs the
Murphi models (rumur from Debian), `make synth` synthesizes the units and
both tops, and `make pnr` lays out the units listed in `tools/tools.mk`.
None of these three is part of CI. Functional top-level tests run the `make
pnr` build with its two slices (`dv/tb/tb_top_small.f`), and the tests that
measure the targets run all ten slices (`dv/tb/tb_top.f`). The commands of
the synthesis and simulation tools stand in `tools/`.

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
model at 150 ns (60 cycles) with reordered responses.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Latency, last byte in to first byte out, 99.9th percentile, IMIX at 100 Gb/s, 1,200 frames over 1,024 flows | 1,200 cycles | 587 cycles (p50 234, max 616), no frame lost | `make test` (`top_imix_1024_latency`) |
| The same over 8 flows | reported beside it | 1,886 cycles (p50 406), no frame lost | `make test` (`top_imix_8_latency`) |
| Loss at 100 Gb/s, eight flows, 64- to 9,216-byte frames | no loss | 640 of 640 frames out | `make test` (`top_flow_eight_flows`) |
| 4,096 new flows of 64-byte frames back to back (148.8 Mpps) | no loss | 4,096 of 4,096 frames out, p99.9 98 cycles | `make test` (`top_flow_new_4096`) |
| Twelve jumbo flows over ten slices | no loss | 96 of 96 frames out | `make test` (`top_flow_twelve_jumbos`) |
| Scan cycles less `max(1, ceil(L/4))`, over every packet of a run | constant | 43 cycles for every packet | `make test` (`top_*`, `slice_*`, `engine_*`) |
| Linked minimum-size packets through the release scheduler | 148.8 Mpps | 200 Mpps, one every two cycles | `make test` (`release_rate`) |
| 4,096 new flows of minimum-size packets, flow tracker alone | 2.69 cycles a packet (148.8 Mpps) | 2.04 cycles on an empty index, 2.60 with the record pool empty | `make test` (`flow_new_flows`, `flow_new_flows_full`) |
| Flow index placement, 1,000,000 live flows, five seeds | no displacement | no stash use, no displacement, fullest row 6 of 8 | `make test` (`test_placement.py`) |
| Chain step alone at full size (continuation RAM, compare, 16 ranges, select), ASAP7 slow corner, 2.5 ns | no negative slack | +445 ps by the estimate, +597 ps with ideal clocks | `make synth` (`chain_step`) |
| Units, synthesis estimate | no negative slack | 0 ps (chain resolver) to +895 ps (scan policy); the flow tracker +11 ps (-177 ps with ideal clocks, worst in its DRAM side) | `make synth` |
| Full top with the flow tracker, ten slices, engine slice kept | no negative slack | -28 ps by the estimate on the kept slice's data input, -160 ps with ideal clocks, 5,535,527 cells, 4.7 GB | `make synth` (`top`) |
| `make pnr` top with the flow tracker, two slices | no negative slack | +3 ps by the estimate, -434 ps with ideal clocks (flow tracker, `u_index.i1_op_q` to `u_cache.way_idle_q`; parser header walk -64 ps), 1,235,523 cells | `make synth` (`top_pnr`) |
| Units laid out on ASAP7, slow and fast corners, 2.5 ns | no negative slack, no DRC violation, every net routed | 17 of 17 runs laid out meet (13 units at full size; the release scheduler, packet buffer, chain lane and scan engine at `make pnr` sizes), with no DRC violation and no unrouted net; the four former hold misses meet with the port budgets of `syn/mgd_tree.sdc` (smallest hold slack 5.8 ps, scan lane at BC); 2 runs at `make pnr` sizes (verdict unit, chain resolver) not laid out yet | `make pnr` |
| Routed netlists against their RTL | equivalent | 17 of 17 equivalent | `make pnr` |
| Routed units started from X, control outputs after reset | every control output known | scan policy, release scheduler, packet buffer, chain lane and scan engine (the last four at `make pnr` sizes) yes; egress no (`egress_tlast`) | `make pnr` |
| One top-level test on the synthesized `make pnr` top | passes | not run to the end (see the synthesis results, section Top-level test on the synthesized netlist) | `make pnr` |
| Table SRAM, one lane and epoch | reported | 42,814,208 bits full size, 4,796,416 `make pnr` | `make synth` (RAM bits), `test_compiler.py` |
| Formal proofs | proved | 6 of 6 pass: 4 full proofs, release and dispatch order bounded at 17 and 16 cycles; 13 of 15 deliberate faults caught | `make formal` |
| Line and branch coverage of `rtl/` | 90% | lines 99.3%, branches 98.9% (Verilator coverage points, 170 tests); 30 of 32 cover points hit | `make ci` (`coverage-report`) |
| Mutants killed | all but at most 2 waived | 31 killed, 2 waived as equivalent, 3 open | `make ci` (`test`) |
| Murphi message and pipeline models | no error | no error, 3,249,680 and 533,180 states | `make model` |
| CI run on 8 cores | half an hour | 31 min 40 s (1,900 s) at a load average below 1 | `.ci/run` |

The synthesis estimate is not sign-off, and the layout figures are those of
single units, not of the block (see `syn/results.rst`).

## Known issues

- The flow tracker meets the 2.5 ns clock at full size by the synthesis
  estimate (+11 ps) but misses by 177 ps with ideal clocks: from the DRAM
  side's write queue and miss states into the read and write addresses,
  from its fill register into the cache's per-entry flops (-52 ps), from C1
  into those flops and from I2 through C0 into the tag stage (-51 ps). All
  200 listed endpoints miss (`make synth`, run `flow_tracker`).
- The full top with the flow tracker misses by the estimate, -28 ps, from
  the packet buffer's read return registers into the kept engine slices,
  and was run before the table sweep, the pending-write table and the
  dispatcher's fate table. It keeps the engine slice as one module, so the
  paths across the slice's border are not timed whole (`make synth`, run
  `top`). A flat run needs about 15 GB and was not made.
- Layout (`make pnr`, unit by unit): units with large RAM macros get large
  dies whose clock tree reaches the registers 280 to 860 ps after the clock
  port, so their port delays are counted from the clock at their registers
  (`syn/mgd_tree.sdc`, read after the constraints). With them every unit
  laid out meets setup and hold at both corners. The RAM macros are
  abstracts scaled from the ASAP7 fakeram. The verdict unit and the chain
  resolver at the `make pnr` sizes, the engine slice, the flow tracker and
  the whole block are not laid out, so their gate-level reset tests have
  not run in `make pnr`. The top-level test on the synthesized `make pnr`
  top (case `flow_split_slices`) has not been run to the end in the
  four-state simulator, so it fails in `make pnr`.
- `tb_gate_egress`: in the routed egress started from X, `egress_tlast`
  stays unknown after reset while `egress_tvalid` is 0, because it is read
  straight from the beat queue's storage, which has no reset.
- The table sweep frees at most one index entry every `FLOW_SWEEP_INTERVAL`
  cycles (plus about five), only records the context cache has let go of,
  and none while its 128-entry free list is full, so after many flows go
  idle at once a new flow can still displace an idle one. Idle flows in the
  stash are freed only after moving to a row. The last-seen times are an
  on-chip array of 1,048,576 by 24 bits.
- `top_flow_pool_recycle`: every frame is tracked and no flow is displaced,
  but 15 flows that come back after `FLOW_TIMEOUT` and before the sweep
  reaches them restart in place (`FLOW_TIMEOUTS` 15, `FLOW_NEW` 10,057),
  which the specification allows and the flow model does not expect (0 and
  10,072).
- Flow tracker limits found by reasoning or by the Murphi models, not seen
  in tests: a lookup waiting in I2 holds every later lookup, and a sweep's
  row lock can hold a lookup in I1 while the install ahead waits for a way;
  false matches return through a four-entry queue that can stop lookups when
  it fills while the index stage is full; a packet passes untracked after a
  fourth false match (seen only with equal flow seeds); order through false
  matches holds only while one of eight return slots is free, and the FT-27
  test passed on the RTL before the return slots too, so it has not shown
  the fault; a write-back answered with an error leaves a stale record that
  a later miss trusts. The per-entry state other than valid bits and tags
  (in-flight counts, flags, generations) is about 120,000 flops.
- The two-slice (`make pnr`) build scans minimum-size packets at 0.144 a
  cycle (57.6 Mpps), because each slice keeps four packets between scan
  start and verdict, so under thousands of new flows of minimum-size frames
  at line rate it fills the context cache with packets in flight and the MAC
  source loses frames (`top_flow_set_in_flight` 1,541 of 5,003,
  `top_flow_reset_resume` 1,540, `top_flow_reset_seeds` 972 of 4,096). The
  ten-slice `top_flow_new_4096` loses none.
- `top_flow_evict_remiss`: every one of its 5,000 new flows evicts a dirty
  record, and with write responses up to 1,000 cycles late the DRAM model,
  which takes at most 64 writes outstanding, answers about one write per 9
  cycles. New flows arrive every 2.69 cycles, so the MAC source loses 2,319
  of 5,003 frames although the tracker keeps 64 write-backs in flight.
- `buffer_thin_bank`: a jumbo frame admitted with three banks holding free
  cells, two of them nearly empty, then writes alternately into the other
  two, and ten urgent engines on one of them wait past the 11-cycle bound.
  Admission counts the banks only at the frame start. A frame start waits
  while fewer than three banks hold free cells.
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
- The scan pipeline's fixed part is 43 cycles. The verdict queue is 4 deep,
  which limits a slice to about 0.07 minimum-size packets a cycle.
- The Murphi message model leaves out drop-flow, the dropped range,
  generations and liveness, so that it finishes within five minutes, and
  the pipeline model has no index. Its table sweep reads the record from
  DRAM, while the RTL takes the idle time from an on-chip last-seen array.
  Its cases FT-25 to FT-27 have unit tests.
- `make formal` proves release and dispatch order only to a bounded depth,
  the carry-acknowledge bound at two slices only, and the buffer's 11-cycle
  urgent-read bound not at all. Two of its 15 deliberate faults are not
  caught (an aging sweep that frees an in-flight entry, undecided after 600
  s; carry writes drained in a fixed order).
- The cover points `c_list_near_capacity` (a dispatcher ready list within
  two cells of full) and `c_frames_back_to_back` (two frame starts in
  consecutive cycles at the parser) are never hit. They stand in
  `dv/known_failures.txt`, so coverage passes without them. Coverage comes
  from the unit and two-slice top tests only, and Verilator gives
  continuous assignments no points.
- Mutants M034, M038 and M043 survive and are open in
  `dv/mutants/mutants.csv`, each with its reason (M034 is equivalent by a
  written argument, not by a tool, and at most two rows may be waived). No
  rows were drawn for the table sweep, the pending-write table, the fate
  table or the other code added with them.
- Alerts: one record takes about 10 cycles to write, and a longer run of
  alerts than the 64-record queue absorbs is dropped and counted (counter
  54). A write response left from before a reset is ignored only if no new
  record is in flight.
- The drop-flow counter's adder at the top is not hit with two pulses in one
  cycle by any test; the register block's input is (`regs_*`).
- A CI run takes 31 min 40 s on 8 cores from a clean clone (`.ci/run`),
  just over the half-hour aim, mostly for the ten-slice top-level build and
  its target runs, the coverage builds and the mutants. On 2 cores it would
  take well over an hour.
