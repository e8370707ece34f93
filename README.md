# Mangalia-DPI

Mangalia-DPI is an inline content-inspection block for a firewall SoC. It sits
between a 100GbE MAC and the forwarding pipeline, stores every frame, parses
its headers, scans TCP and UDP payloads against up to 8,192 byte-string
signatures, and then forwards, flags or drops the frame. The exact-match core
is the trie-bitmap minimal perfect hash of "A 10-Gbps High-Speed Single-Chip
Network Intrusion Detection and Prevention System" (sections IV and V), with
4-byte chunks, a chain state per byte alignment and separate 1-, 2- and
3-byte suffix detectors.

```
 ingress AXI-S 512b                                          egress AXI-S 512b
 ---+--> packet buffer (512 KB, 8 banks) -------------> egress ------------->
    |          ^ engine reads                              ^ release jobs
    v          |                                           |
  parser --> dispatcher --> engine slice x10 -----> release scheduler
                 |          (scan engine, chain              ^
                 |           resolver, verdict unit)         | direct verdicts
                 +-------------------------------------------+
 host AXI4 128b <--> table manager (image DMA, CRC-32, two epochs) --> slices
 AXI4-Lite 32b  <--> registers, 64-bit counters --> irq
 DRAM AXI4 256b      flow tracker (specified, not built yet)
```

## Documents

- `doc/interface.rst`: ports, registers, packet classes, scanning rules, the
  table image format and what reset does.
- `doc/flow_tracker.rst`: the flow tracker and its Murphi models.
- `doc/architecture.rst`: the microarchitecture, memories and budgets.
- `doc/design_review.rst`: review findings and the test that covers each.
- `include/mgd_regs.h`: the register map for software.
- `tools/README.rst`: which tool runs each step.

## Features on main

- Parser for Ethernet with up to two VLAN tags, IPv4 with options, IPv6
  with up to four extension headers, TCP and UDP, with the nine packet
  classes of the specification, their counters and action registers.
- Packet buffer of 8 banks x 1,024 cells of 64 bytes, with a write that never
  waits, per-bank free lists, packet IDs with an allocation generation,
  urgent engine reads ahead of egress, and admission for a 9,216-byte frame.
- Dispatcher with the class, no-image and overload policies, a ready list
  for every packet the buffer can hold, and late binding of packets to the
  least-loaded engine slice.
- Engine slices (10 at full size): four positions a cycle, TriBiCa chunk and
  short detectors, pair and suffix detectors, the one-cycle chain-state step,
  carry-in and carry-out with sequence and image-generation tags, and a
  verdict unit that qualifies every event of a cycle in parallel, records 16
  events and counts the rest. Scan time depends on payload length alone.
- Table manager that loads images over the host master with header, length
  and CRC-32 checks, into the idle epoch, and switches epochs between
  packets.
- Release scheduler and egress, with drop paths that free cells without
  egress and links matched on head cell and generation.
- AXI4-Lite registers, 96 counters of 64 bits, scan profile register and a
  level interrupt for table loads.
- A Python reference model (table compiler with reseeding, brute-force
  matcher, verdict, parser and flow models), pcaps written by scapy and
  checked against tshark, a SystemVerilog testbench with MAC, DRAM, host and
  register models, and two Murphi models of the flow context cache.

## Running the checks

The test command is `make ci`, which runs `lint`, `test`, `elab` and
`mutants`. `.ci/run` installs what they need (tshark from Debian, scapy and
pytest from PyPI) and then runs it. `make model` runs the Murphi models
(rumur from Debian), and `make synth` synthesizes the units; neither is part
of CI.

## Measured results

Figures from the 10-slice top level use the small tables of the `make pnr`
configuration with the full slice count, because the full tables do not fit a
simulation (see known issues).

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Latency, last byte in to first byte out, 99.9th percentile, IMIX at 100 Gb/s, 1,200 frames over 1,024 flows | 1,200 cycles | 546 cycles (p50 201, max 560), no frame lost | `make test` (`top_imix_1024_latency`) |
| 4,096 new flows of 64-byte frames back to back | no loss | 4,096 of 4,096 frames out, none lost | `make test` (`top_new_flows_4096`) |
| The same over 8 flows | reported | 530 cycles (p50 200) | `make test` (`top_imix_8_latency`) |
| Scan cycles less `max(1, ceil(L/4))`, over every packet of a run | constant | 26 cycles for every packet | `make test` (`top_*`, `slice_*`, `engine_*`) |
| Worst setup slack at the ASAP7 slow corner, 2.5 ns, synthesis estimate | no negative slack | +1 ps (dispatcher) to +727 ps (verdict unit); +45 ps full top, +50 ps `make pnr` top | `make synth` |
| The same with ideal clocks and no buffering | no negative slack | misses in four runs, worst -1,350 ps in the full top (known issues) | `make synth` |
| Mutants killed | all but at most 2 waived | 25 killed, 2 waived as equivalent, 3 open | `make mutants` |
| Murphi message and pipeline models | no error | no error, 1,337,245 and 533,180 states | `make model` |

The latency figures were measured without the flow tracker, so every packet
is its own flow and the DRAM model is idle. They are not yet the figures of
the requirement's conditions (flows scanned one packet at a time, DRAM at
150 ns). The synthesis estimate is not sign-off: hold, the fast corner,
`make pnr` and the equivalence check have not been run.

## Known issues

- The flow tracker is not built. The DRAM master is idle, every packet is
  its own flow, and no order is kept between packets. Matches across TCP
  segments, the TCP sequence cases, drop-flow and the dropped-range rule
  work in the slice and the models but not yet at the top level. Design
  review rows DR-05, DR-06, DR-08, DR-10, DR-12, DR-13, DR-16 and DR-19 to
  DR-21 are covered by the Murphi models only.
- The alert DMA is not built. The host write channels are idle, no alert
  record is written, counters 31 and 32 stay zero and interrupt bits 2 and 3
  never rise. `top_overlap`, `top_short_sigs` and `top_retransmit` fail on
  the missing alerts (listed in `dv/known_failures.txt`).
- `top_reset_in_traffic` fails: after a reset in mid-traffic the block
  receives 13 frames that the reference model does not expect. The cause
  (MAC source model or block) is not found yet.
- The tables at full size need 25.7 Mbit per lane and epoch, 257 MB in all
  (`doc/architecture.rst`), far above the architecture's 4 Mbit estimate,
  because pair entries carry their outputs with the rule inline. The full
  size cannot be built as it stands (DR-17).
- Capacities: the generated 8,192-signature set needs 28,157 chunks, 25,860
  multi-chunk states and 24,431 pair entries against 16,384 each, and
  whole-chunk NOP sleds of seven lengths exceed the 8 pair slots. Both are
  expected failures in `test_compiler.py`. Common endings such as
  `user.php?`, `auth.php?` and three more exceed the 4 suffix slots
  (DR-18).
- Timing with ideal clocks misses in four runs of `make synth`: the full top
  by 1,350 ps (free-running counters in `mgd_chain_resolver` and
  `mgd_engine_delay` merged across all slices into one register that drives
  the whole die), the packet buffer by 330 ps (free-list counts through the
  bank choice in `mgd_buffer_writer`), the registers by 280 ps (scan
  profile fold over ten slices) and the dispatcher by 174 ps (`job_ready` to
  `job_valid` in `mgd_dispatch_select`).
- The `make pnr` top has 2.82 million cells, because level arrays under
  4,096 bits become flops. `make pnr`, `make coverage` and `make formal` are
  not built, and Poppy runs are not part of CI.
- Mutants M006 (buffer free-list queue count), M022 (RAM-backed delay ring,
  not built in the `make pnr` configuration the engine tests use) and M034
  (verdict tree framing reset value) survive and are listed as open in
  `dv/mutants/mutants.csv`.
- The release scheduler takes three operations for a linked packet, so once
  the flow tracker sends links it releases one packet every 3 cycles
  against a budget of one every 2.
- The slice does not forward its own carry to a job that continues the flow
  it has just scanned, so a job flag or a dispatcher rule is needed before
  carry-in is used.
- The packet generation is 8 bits, so a stale link to a head cell that has
  been reallocated exactly 256 times would match.
- The 11-cycle bound on urgent buffer reads assumes free cells spread over
  the banks and is untested with free cells in only two or three banks.
- The parser takes 61,000 cells, mostly copies of its 256-byte window.
- Several unit testbenches start with reset low and rely on the first clock
  edge to clear random start state.
- A CI run takes about 26 minutes on 8 cores, well over the ten-minute aim,
  mostly for the 10-slice top-level build and the 30 mutant builds.
