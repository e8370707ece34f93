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
  parser --> scan policy --> dispatcher --> engine slice x10
    |                            |          (scan engine, chain resolver,
    |                            |           verdict unit)
    |                            +--> completion <--+ verdicts
    |                                     |
    |                                     v
    |                              release scheduler
    +--> alert DMA <-- verdicts ----------+
 host AXI4 128b <--> table manager (image DMA, CRC-32, two epochs) --> slices
                <--- alert DMA (ring writes)
 AXI4-Lite 32b  <--> registers, 64-bit counters --> irq
 DRAM AXI4 256b      flow tracker (built and unit-tested, not yet in mgd_top)
```

## Documents

- `doc/interface.rst`: ports, registers, packet classes, scanning rules, the
  table image format, the compiler's limits, alerts and what reset does.
- `doc/flow_tracker.rst`: the flow tracker and its Murphi models.
- `doc/architecture.rst`: the microarchitecture, memories and budgets.
- `doc/design_review.rst`: review findings and the test that covers each.
- `syn/results.rst`: the synthesis results.
- `include/mgd_regs.h`: the register map for software.
- `tools/README.rst`: which tool runs each step.

## Features on main

- Parser for Ethernet with up to two VLAN tags, IPv4 with options, IPv6
  with up to four extension headers, TCP and UDP, with the nine packet
  classes of the specification, their counters and action registers. The
  header window is stored once per frame and read by offset.
- Packet buffer of 8 banks x 1,024 cells of 64 bytes, with a write that never
  waits, per-bank free lists, packet IDs with a 16-bit allocation
  generation, urgent engine reads ahead of egress, and admission for a
  9,216-byte frame.
- Scan policy (class, no-image and overload policies with their counters)
  and a dispatcher with per-flow order, flow holds until the carry write is
  acknowledged, and late binding of packets to the least-loaded slice.
- Engine slices (10 at full size) on the rebuilt matching tables: four
  positions a cycle, TriBiCa chunk, short, pair, suffix and output
  detectors, the one-cycle chain step with its continuation RAM and 16
  ranges, flattened output lists with the rule inline, 23 events per lane
  a cycle all qualified in that cycle, 16 recorded events and exact counts,
  carry with a valid-byte count and tag checks. Scan time depends on payload
  length alone.
- Table compiler for any 8,192 signatures of 1 to 128 bytes within the
  specification's limits, at 18-bit states (262,144 per lane and epoch),
  rejecting by name the key or state that does not fit. Table manager
  loading format-version-2 images with header, length and CRC-32 checks into
  the idle epoch, and switching epochs between packets.
- Release scheduler that takes a linked packet every two cycles, and egress,
  with drop paths that free cells without egress.
- Alert DMA writing two 64-byte ring entries per alert into the host ring,
  publishing the producer index after the write responses, with interrupt
  coalescing by count and by time and counts of records dropped on a full
  ring, a full queue or a write error.
- AXI4-Lite registers, 64-bit counters per port, per action, per statistics
  group and for every drop, scan profile register and a level interrupt.
- Flow tracker as a unit (`rtl/flow/`): flow index of two banks of rows of
  eight with a 64-entry stash and a record pool, cleared after reset,
  4,096-entry write-back context cache with 32 outstanding DRAM misses,
  joined misses and write-back ordering, TCP sequence cases, carry,
  drop-flow and dropped range at completion. It passes its unit tests but is
  not yet instantiated in `mgd_top` (see known issues).
- A Python reference model (table compiler with reseeding, table-driven
  scanner, brute-force matcher, verdict, parser, flow and flow-index
  placement models), pcaps written by scapy and checked against tshark, a
  SystemVerilog testbench with MAC, DRAM, host and register models, and two
  Murphi models of the flow context cache.

## Running the checks

The test command is `make ci`, which runs `lint`, `elab` and `test` side by
side, with the mutants of `dv/mutants/mutants.csv` run by the test runner.
`.ci/run` installs what they need (perl, tshark and ccache from Debian,
scapy and pytest from PyPI) and then runs it. `make model` runs the Murphi
models (rumur from Debian), and `make synth` synthesizes the units and both
tops. Neither is part of CI. Functional top-level tests run the `make pnr`
build with its two slices (`dv/tb/tb_top_small.f`), and the tests that
measure the targets run all ten slices (`dv/tb/tb_top.f`). The commands of
the synthesis and simulation tools stand in `tools/`.

## Measured results

Top-level figures use the small tables of the `make pnr` configuration,
because the full tables do not fit a simulation.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Latency, last byte in to first byte out, 99.9th percentile, IMIX at 100 Gb/s, 1,200 frames over 1,024 flows, ten slices | 1,200 cycles | 587 cycles (p50 219, max 650), no frame lost | `make test` (`top_imix_1024_latency`) |
| The same over 8 flows | reported | 559 cycles (p50 219) | `make test` (`top_imix_8_latency`) |
| 4,096 new flows of 64-byte frames back to back, ten slices | no loss | 4,096 of 4,096 frames out | `make test` (`top_new_flows_4096`) |
| Scan cycles less `max(1, ceil(L/4))`, over every packet of a run | constant | 43 cycles for every packet | `make test` (`top_*`, `slice_*`, `engine_*`) |
| Linked minimum-size packets through the release scheduler | 148.8 Mpps | 200 Mpps, one every two cycles | `make test` (`release_rate`) |
| 4,096 new flows of minimum-size packets, flow tracker alone | 2.69 cycles a packet (148.8 Mpps) | 1.96 cycles on an empty index, 2.57 with the record pool empty | `make test` (`flow_new_flows`, `flow_new_flows_full`) |
| Flow index placement, 1,000,000 live flows, five seeds | no displacement | no stash use, no displacement, fullest row 6 of 8 | `make test` (`test_placement.py`) |
| Chain step alone at full size (continuation RAM, compare, 16 ranges, select), ASAP7 slow corner, 2.5 ns | no negative slack | +445 ps by the estimate, +597 ps with ideal clocks | `make synth` (`chain_step`) |
| Units and the `make pnr` top, synthesis estimate | no negative slack | +3 ps (engine slice, registers) to +895 ps (scan policy), `make pnr` top +15 ps; full top not run since the rebuild | `make synth` |
| The same with ideal clocks | no negative slack | every unit meets but the flow tracker (-661 ps); full top -1,350 ps in the first build, not run since | `make synth` |
| Table SRAM, one lane and epoch | reported | 42,814,208 bits full size, 4,796,416 `make pnr` | `make synth` (RAM bits), `test_compiler.py` |
| Parser area | reported | 40,007 cells (60,973 before) | `make synth` (`parser`) |
| Mutants killed | all but at most 2 waived | 30 killed, 2 waived as equivalent, 5 open | `make mutants` |
| Murphi message and pipeline models (unchanged since the first build) | no error | no error, 1,337,245 and 533,180 states | `make model` |
| CI run on 8 cores | ten minutes | 18 min 24 s | `.ci/run` |

The top-level latency figures were measured without the flow tracker, so
every packet is its own flow and the DRAM model is idle. They are not yet the
figures of the requirement's conditions (flows scanned one packet at a time,
DRAM at 150 ns). The synthesis estimate is not sign-off: hold, the fast
corner, `make pnr` and the equivalence check have not been run.

## Known issues

- The flow tracker is built and passes its unit tests, but it is not
  instantiated in `mgd_top`. An integrated copy failed the testbench's
  reset check, and the top's synthesis stopped on an ownership array of
  86,016 bits that is built from flops. So at the top level every packet is
  still its own flow, no order is kept between packets, the DRAM master is
  idle, and the latency figures are not those of the requirement's
  conditions. The 15 `top_flow_*` tests are registered and listed in
  `dv/known_failures.txt`, including the epoch switch while a jumbo is
  mid-scan and its flow's next packet waits (`top_flow_epoch_switch`).
- The flow tracker lacks the table sweep (`FLOW_SWEEP_INTERVAL` is unused),
  the return of freed records to the pool, the cache aging sweep, moving
  stash entries back into rows, the prefetch after headers and DRAM error
  responses. Without the sweep the pool runs dry after 1,048,576 new flows
  (8,192 in `make pnr`), and every later new flow displaces an idle one.
- Flow tracker weaknesses found by reasoning, not seen in tests: false
  matches return through a 4-entry queue, and three at once with a full
  index and a waiting hit can stop lookups for good; a lookup waiting for a
  way, miss slot or parking slot holds every later lookup; an idle time over
  2^23 units (about 2.4 hours) reads as recent; a packet can reject at most
  three candidates (asserted). Its entry state is about 245,000 flops.
- The Murphi models were not changed for the revised flow index, and ten of
  the FT cases are not directed tests yet.
- The slice does not forward its own carry when a job continues the flow it
  has just scanned. The dispatcher sets `continue_flow` in the job, and the
  slice does not read it yet, so once flows are tracked such a job would
  start from the root.
- `top_flow_set_in_flight`: with egress held off for 30,000 cycles the block
  takes only 585 of 5,003 minimum-size frames, although the buffer has room
  for the rest. The cause is not found.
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
  The suffix keys are split 16,384, 8,192 and 8,192 over the three lengths.
- The scan pipeline's fixed part grew from 26 to 43 cycles. The verdict
  queue is still 4 deep, and a slice's throughput on minimum-size packets
  was not measured.
- The full top was not synthesized after the rebuild, so its figures are
  those of the first build. The `make pnr` top keeps one counter per slice.
- With free cells in only two or three banks, ten urgent engines wait past
  the 11-cycle bound (`buffer_two_banks`, `buffer_three_banks`), and when
  only one bank has prefetched cells two consecutive cells of a packet land
  in it (`buffer_one_bank`). All three are listed known failures.
- Mutants M034, M038, M041, M043 and M044 survive and are open in
  `dv/mutants/mutants.csv`, each with its reason.
- Alerts: one record takes about 10 cycles to write, and a longer run of
  alerts than the 64-record queue absorbs is dropped and counted (counter
  54). A write response left from before a reset is ignored only if no new
  record is in flight.
- `make pnr`, `make coverage` and `make formal` are not built, and Poppy
  runs are not part of CI.
- The release testbench does not use the shared unit harness yet.
- A CI run takes 18 min 24 s on 8 cores, over the ten-minute aim, mostly for
  the ten-slice top-level build and its five target runs.
