Mangalia-DPI microarchitecture
==============================

This is the design as a new member of the team would want it explained. The
ports, registers and table formats are specified in the interface
specification, and the flow tracker in the flow-tracking specification. Everything runs on one 400 MHz
clock with one reset, so there are no clock crossings.

Block diagram
-------------

.. code-block:: text

    ingress AXI-S 512b                                        egress AXI-S 512b
    ---+--> packet buffer (512 KB, 8 banks) ---------> egress --------------->
       |          ^ engine reads          ^ cells         ^ release jobs
       v          |                       |               |
     parser --> dispatcher --> engine slice x N --> release scheduler
                   |   ^         (scan engine,        ^
                   |   |          chain resolver,     | direct verdicts
                   |   |          verdict unit)       |
                   |   +------- flow tracker (not built yet, DRAM 256b)
                   +--------------------------------------+
    host AXI4 128b <--> table manager (image DMA, CRC-32, epochs) --> slices
    AXI4-Lite 32b  <--> registers and counters --> irq

A frame is written cell by cell into the packet buffer as it arrives, and the
parser watches the same beats. Once the last beat is in, the parser issues a
descriptor. The dispatcher decides whether the packet is scanned, hands it
to a free engine slice, and tells the release scheduler about it. The slice
reads the payload from the buffer, scans it and produces a verdict. The
release scheduler then either queues the packet for egress or frees its
cells.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Unit
     - Module
     - Job
   * - Parser
     - ``mgd_parser``
     - classes the frame and extracts the 5-tuple, payload offset and
       length, TCP sequence and flags from the first 256 bytes
   * - Packet buffer
     - ``mgd_packet_buffer``
     - 8 banks of 1,024 cells, per-bank free lists, cell links, read
       arbitration between the engines and egress
   * - Dispatcher
     - ``mgd_dispatcher``
     - class and overload policy, ready list, late binding of packets to
       slices
   * - Engine slice
     - ``mgd_engine_slice``
     - window feeder, detectors, chain resolver and verdict unit of one
       engine
   * - TriBiCa lookup
     - ``mgd_tribica_lookup``
     - one hashed detector, both epochs, one lookup a cycle
   * - Rule and verdict unit
     - ``mgd_verdict_unit``
     - qualifies every event of a cycle, folds the verdict, records 16
       events, counts the rest
   * - Release scheduler
     - ``mgd_release``
     - waits for each packet's verdict and predecessor, then sends it to
       egress or drops it
   * - Egress
     - ``mgd_egress``
     - reads released cells and streams them out
   * - Table manager
     - ``mgd_table_manager``
     - image DMA, header and CRC-32 checks, broadcast into the idle epoch,
       epoch switch
   * - Registers
     - ``mgd_regs``
     - AXI4-Lite registers, 96 counters of 64 bits, scan profile, interrupt
   * - Flow tracker
     - not built yet
     - see the flow-tracking specification
   * - Alert DMA
     - not built yet
     - two 64-byte ring entries per alert, see the interface specification,
       section Alerts

Matching
--------

An engine scans four stream positions per cycle. Lane ``a`` takes position
``4t + a``, so it always moves by whole chunks along one byte alignment. At
its position each lane looks up the 4-byte chunk, the 3- and 2-byte short
strings, and the byte. The chunk and short detectors are TriBiCa lookups
(see the paper "A 10-Gbps High-Speed Single-Chip Network Intrusion Detection
and Prevention System", sections IV and V). Their results feed, one step
later, the pair detector keyed by the lane's previous and current chunk IDs
and the three suffix detectors keyed by the previous chunk ID and the short
string at the lane's position.

The chain state register of a lane is the only loop in the scan. Each cycle
it compares the state against the pair entry's exception ranges, all in
parallel, and takes the first hit or the default. Everything else is fed
forward, so the detectors can be as deep as timing wants.

We number multi-chunk states in preorder of the failure tree, so "every state
that ends with prefix Q" is one range of numbers. That is what lets a pair
entry describe every transition and every whole-chunk output with a handful
of ranges. For example, with signatures ``ABCD`` and ``XABC`` (each letter a
chunk), the pair ``(B, C)`` has default successor ``ABC``, and one exception
whose range is every state that ends in ``XAB`` and whose target is
``XABC``. The output of ``XABC`` sits in the pair entry ``(B, C)`` with the
range of states that end in ``XABC``.

A TriBiCa lookup has ``U = (A - 3) / 2`` level reads for an address width
``A`` and a fixed latency of ``U + 8`` cycles: an input register, three hash
stages of one add-shift round each, the level reads, the low-node read, the
tag select, the item read and the key compare. The hash is add-shift only,
because a multiplier per level per detector in 40 lanes would cost more area
than the bitmaps.

Memories
--------

Every table exists twice, once per epoch, in separate RAMs, so a load never
takes a read slot. Each lane has its own copy, because each does one lookup
per detector per cycle on single-port RAMs. The table below gives the bits
of one lane and one epoch, from the item widths in the package.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Table
     - Full size (Mbit)
     - ``make pnr`` (Mbit)
   * - Chunk
     - 2.54
     - 0.30
   * - Short 2, short 3, short 1
     - 0.57, 1.20, 0.02
     - 0.07, 0.13, 0.02
   * - Pair
     - 15.37
     - 1.74
   * - Suffix 1, 2 and 3
     - 6.00
     - 0.68
   * - One lane and epoch
     - 25.7
     - 2.94
   * - All copies (lanes x slices x 2 epochs)
     - 2,055 (257 MB)
     - 47 (5.9 MB)

The pair entries dominate, because each of their eight slots can hold a
signature output with its rule inline. This is far above the architecture's
estimate of about 4 Mbit per lane, and the full-size figure cannot be built
as it stands. Since every signature has exactly one output entry, the
outputs of a lane fit in 8,192 entries. Keeping them in an 8-bank output
memory, with a pointer and a count in the pair and suffix entries, would cut
the pair table to about a third. This is listed as a known issue together
with the table capacities (design review DR-17).

The packet buffer is 8 banks of 1,024 cells of 64 bytes (512 KB) plus the
cell links. A packet is named by its head cell and that cell's allocation
generation (``PKT_GEN_W``, 16 bits), which the free list bumps every time it
hands the cell out. A link that names a packet already released can only
match again after its head cell has been handed out 65,536 more times, and
since every reuse needs a whole packet to be stored, given its verdict and
freed, that takes far longer than a link request waits between the flow
tracker and the release scheduler. The flow tables are described in the
flow-tracking specification.

Capacities
----------

The compiler checks these and rejects an image that exceeds one, naming it.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Capacity
     - Full size
     - ``make pnr``
   * - Signatures
     - 8,192
     - 1,024
   * - Chunks
     - 16,384
     - 2,048
   * - Short 2 and short 3 strings
     - 4,096 and 8,192
     - 512 and 1,024
   * - Pair entries
     - 16,384
     - 2,048
   * - Multi-chunk chain states
     - 16,383
     - 2,047
   * - Suffix keys (each length)
     - 4,096
     - 512
   * - Slots in a pair entry, in a suffix entry
     - 8, 4
     - 8, 4
   * - Port ranges
     - 32
     - 32

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - Scan capacity
     - 10 engines x 4 bytes x 400 MHz = 128 Gb/s
   * - One flow
     - 12.8 Gb/s, one packet per flow in scan
   * - Minimum-size packets
     - 148.8 Mpps, one every 2.69 cycles. The parser, dispatcher and
       release scheduler take one packet every two cycles
   * - Packet buffer
     - 512 KB, 42 us at 100 Gb/s
   * - Admission reserve
     - 145 cells, one 9,216-byte frame
   * - DRAM misses
     - 148.8 Mpps x 150 ns needs 23, 32 provided (flow tracker)
   * - Latency target
     - 1,200 cycles, last byte in to first byte out, 99.9th percentile,
       IMIX at 100 Gb/s over 1,024 flows
