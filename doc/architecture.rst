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
     parser --> scan policy --> flow tracker --> dispatcher --> engine slice x N
       |                          ^  ^                          (scan engine, chain
       |         DRAM AXI4 256b --+  | carry, completions        resolver, verdict unit)
       |                             |                                | verdicts, carry
       |                             +------------ completion <-------+
       |                                               |
       |                                               v
       |                                        release scheduler
       +--> alert DMA <-- verdicts --------------------+
             |
    host AXI4 128b <--> table manager (image DMA, CRC-32, epochs) --> slices
    AXI4-Lite 32b  <--> registers and counters --> irq

A frame is written cell by cell into the packet buffer as it arrives, and the
parser watches the same beats. Once the last beat is in, the parser issues a
descriptor. The scan policy decides whether the packet is scanned, and the
flow tracker finds its flow, checks its TCP sequence and links it behind the
flow's previous packet. The dispatcher hands scanned packets to a free engine
slice, one packet per flow at a time. The slice reads the payload from the
buffer, scans it with the carry from the flow's previous packet and produces
a verdict and a new carry. The verdict goes through the tracker's completion,
which applies the flow's drop-flow flag and dropped range, to the release
scheduler. That either queues the packet for egress or frees its cells, and
tells the tracker.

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
   * - Scan policy
     - ``mgd_dispatch_policy``
     - class, no-image and overload policy ahead of the flow tracker
   * - Dispatcher
     - ``mgd_dispatcher``
     - per-flow order, flow holds until the carry write is acknowledged,
       late binding of packets to slices, 64 job places per slice
   * - Completion
     - ``mgd_completion``
     - passes slice and direct verdicts through the flow tracker's
       completion to the release scheduler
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
     - AXI4-Lite registers, 64-bit counters, scan profile, interrupt
   * - Flow tracker
     - ``mgd_flow_tracker``
     - flow index with stash, context cache over the DRAM records, return
       slots for order through false matches, TCP sequence check, carry,
       drop-flow and dropped range (see the flow-tracking specification)
   * - Alert DMA
     - ``mgd_alert_dma``
     - descriptor RAM by head cell, 64-record queue, ring writer and
       interrupt coalescing (interface specification, section Alerts)

Matching
--------

An engine scans four stream positions per cycle. Lane ``a`` takes position
``4t + a``, so it always moves by whole chunks along one byte alignment. At
its position each lane looks up the 4-byte chunk, the 3- and 2-byte short
strings and the byte. The chunk, short, pair, suffix and output detectors
are TriBiCa lookups (see the paper "A 10-Gbps High-Speed Single-Chip Network
Intrusion Detection and Prevention System", sections IV and V), all built
from one parameterized module.

The chain state register of a lane is the only loop in the scan, and it
lives in ``mgd_chain_step``. A chain state is a prefix of whole chunks of
some signature, so 8,192 signatures of 128 bytes give up to 262,144 states
and states are 18 bits. Each cycle the step picks the first of three
candidates. The continuation table, read with the state as its address,
holds one child of the state and the chunk that leads to it, and an exact
4-byte compare with the current chunk takes it. Otherwise the pair entry of
the lane's previous and current chunk IDs brings up to 16 ranges, compared
in parallel with the state register, and the first range that holds the
state gives the target. Otherwise the pair entry's two-chunk state, the
chunk's one-chunk state or the root is taken. The pair entry and its ranges
are fed forward, so only the continuation RAM read, the compare and the
select sit between the state register and the RAM address. The RAM's own
address register holds the next state.

We number states in preorder of the failure tree, so "every state that ends
with prefix Q" is one range of numbers. Ranges are only needed where the
continuation row cannot help. For example, with signatures ``ABCD`` and
``XABE`` (each letter a chunk), state ``XAB`` continues through its own row
to ``XABE``, while state ``XAB`` reading ``C`` must fall back to ``ABC``.
That fall-back is the one range of the key ``(B, C)``: every state that ends
in ``AB`` goes to ``ABC``. Signatures that share their endings after
unrelated prefixes (``user.php?``, ``auth.php?``) need no range at all.

Outputs are looked up outside the loop from states the step has already
produced. The output detector is keyed by the new state after each step and
the suffix detectors by the state before the step and the short ID of the
bytes at the lane's position. Their entries point to flattened lists that
hold every signature ending there, nested ones included, each with its rule
inline. A lane can produce 23 events a cycle (a state list of 8, three
suffix lists of 4 and three short outputs), and the verdict unit qualifies
every one of them in that cycle.

A TriBiCa lookup has ``U = (A - 3) / 2`` level reads for an address width
``A``. The hash is add-shift only, because a multiplier per level per
detector in 40 lanes would cost more area than the bitmaps. The last level
is split so that no low node holds one tag twice, which the largest
detectors need to partition.

A packet's carry normally comes from the flow tracker, which stored it when
the flow's previous packet finished. When the dispatcher gives a slice the
next packet of the flow that slice has just scanned, it sets
``continue_flow`` in the job, and the slice takes the carry from its own
last scan instead. The slice keeps
one saved carry, that of the last job it took with carry-out enabled.
Jobs without carry-out in between leave it alone, and a job of another flow
with carry-out replaces it, so the dispatcher only continues a flow while
the slice still holds that flow's carry. The sequence and image-generation
tags are checked exactly as for a carry from the tracker. The slice still
writes every carry-out to the tracker, for the time the flow moves to
another slice.

The dispatcher decides by flow and never by the carry tags. If slice E ends
F.P1 with ``EVIL``, then scans G.Q1 and G.Q2, and F.P2 (``CODE...``) comes
to E a few cycles later, G's carry has replaced F's, so F.P2 is not
continued. It waits for the acknowledge of F.P1's carry write and reads the
tracker's copy. Had the slice taken the saved carry, it would have loaded
G's states and missed ``EVILCODE``, or, with G's sequence numbers lined up
with F's, found a match of G's in F. An old retransmission of F between two
of F's packets has no carry-out, so it leaves F's saved carry alone.

When a packet continues its flow, its start alignment usually differs from
that of the packet before, so every lane's end state goes into the
continuation RAM address of another lane. The four lanes' RAMs lie far
apart, and an earlier build that passed the states straight from each
step into the next packet's preload tied every lane's step to every other
lane's RAMs. Its layout missed the clock by 665 ps on that path. The lanes
now keep their end states and last chunk IDs in registers after their own
step, and each lane picks its own start carry from those registers of every
lane. A continued packet that
directly follows the packet that saved the carry therefore starts one
cycle after that packet's last scan cycle. The whole packet moves by that
cycle, its feed-forward pair lookups included, because the pair key of its
first chunk is formed several cycles before its first step and must still
see the previous packet's last chunk ID. Its own scan cycles do not change,
so scan time still depends on the length alone. The lane registers are the
saved carry itself, written by every packet with carry-out and read only by
a job marked as continuing, so a packet of another flow passing through
them never hands its states to the wrong flow.

The dispatcher keeps 64 job places for each slice in a ring, and every job
takes the next place when it is issued. The job carries a tag with the slice
and the place index, and the slice sends the tag back with its carry-out.
The carry pacer and the tracker pass it on with the write, and the
acknowledge returns it, so the dispatcher clears the place's pending flag by
index. For example, the acknowledge of the job in place 17 of slice 3 clears
bit 17 of slice 3's pending flags and nothing else. An earlier build
compared every acknowledge with the packet IDs of all 64 jobs of all ten
slices and grew from about 27,000 to 118,000 cells. The packet IDs of the
places now sit in one RAM (640 entries at full size), written at issue and
read when the verdict is taken, for the finish that releases the flow.

A place is freed when its job's verdict is taken, and a slice may give up a
verdict only after the acknowledge of its head job, so a place is always
freed after both. This keeps a late acknowledge from clearing the flag of a
newer job in a reused place, and the dispatcher's checker asserts it. It
also means the completion never overtakes the carry write in the tracker.

Engine slice
------------

A slice takes a job from the dispatcher into a queue of six, stamps it with
the active epoch and checks its carry tags as it is taken. The cell walk
then turns each job into a scan descriptor and queues a read of its first
cell in the same cycle, so a packet whose payload lies in one cell leaves
the job queue every cycle. Up to eight descriptors and eight cells (counting
reads in flight) wait ahead of the scan. A packet starts once its first
three cells, or all of them, are queued, and from then on the window moves
four stream positions a cycle. The next packet starts in the cycle after the
last window, so a packet of ``L`` stream bytes takes ``max(1, ceil(L/4))``
cycles of the slice whatever came before it. A packet that continues the
flow of the packet just before it starts one cycle later, for the chain
handover described above.

Each slice reads its own copy of the active epoch and of the image
generations. The table manager registers the copies a cycle after its own
state, so that no register drives all ten slices. A slice can therefore
still stamp the old epoch on a job taken in the cycle after a switch. To
cover that job, the table manager counts the idle epoch as busy for two
cycles after every switch, which is how long the job takes to show in the
slice's busy flags, and only then lets a new load start writing it.

A packet of several cells is walked one link at a time. The read of a cell
gives its data and the number of the next cell, which comes back three
cycles after the read was queued, so one packet alone would keep the read
port busy only every third cycle. We therefore walk three packets at once.
The walks are ranked by age and the oldest queues its reads first, and a job
with cells to read leaves the job queue only while a walk is free. For
example, three frames of two cells each (A, B and C) are read as A0, B0, C0,
A1, B1 and C1 in six cycles, and the next frame follows in the seventh.

The reads of the walks interleave, but the scan must see the cells in
packet order. Every stream cell is given a ticket in packet order as its job
leaves the queue, and the cell lands in the slot of its ticket (the ticket
modulo eight). A read is queued only once its slot has been scanned. Each
read also carries a tier, the rank of the walk that queued it, or the
number of busy walks for a packet's first read. Tier 0 cells count towards
the scan at once. The cells of higher tiers are held in per-tier counts,
and the last read of a walk merges the tier above its own into it when it
lands. The scan's start rule and the look-ahead that makes a read urgent
therefore count only cells that follow on without a gap.

A packet of more than three stream cells can start its scan before its last
cells are in, and the urgent-read bound of the packet buffer only keeps it
fed if no read of a later packet waits in front of its own. Every packet of
127 payload bytes or more, which covers all of those, is therefore walked
alone. Such a job waits until no walk is busy, and no other job with cells
leaves the queue until its last read is queued. The test is on the payload
length alone, because the cell count comes out of the descriptor
arithmetic too late for the pop. This costs no rate, because such a packet
scans for at least 32 cycles and its walk takes about ten.

A frame needs a read for each of its cells, header cells included, so a
frame that has more cells than scan cycles is held to one cell a cycle (the
interface specification, section Scanning). Behind plain TCP headers of 54
bytes a frame of two cells holds at least 11 payload bytes and scans for
three cycles, so the limit only bites on a few payload bytes behind longer
headers. ``slice_short_rate_two_cells``, ``slice_short_rate_three_cells``
and ``slice_short_rate_four_cells`` end in runs of 40 two-cell frames of 11
payload bytes and of 60 three- and four-cell frames behind TCP headers of 54
bytes up to the parser's limit of 256. Half of the latter carry the fewest
payload bytes that give a frame as many scan cycles as cells, so they run at
the read port's limit, and the tests fail on any start slot missed.

Every record of a packet (carried chunks and states, packet fields, tail
bytes and the lanes' carry after the last step) rides a delay line of
exactly the stages between the window that writes it and the stage that
reads it. The lines hold as many packets as the pipeline does, and the
wide ones are rings in two-port RAMs. A packet reserves a place in the
verdict queue at scan start and frees it when its verdict leaves, because
the verdict unit cannot be stalled. The queue is a 32-entry RAM with a
four-entry output queue, which takes one verdict and gives one a cycle.
From scan start to verdict takes about 55 cycles, so 32 places keep one
packet every two cycles. A run of packets of four stream bytes or less given
one a cycle fills them, and the slice then waits for verdicts to leave.

The dispatcher feeds the slices by credits. It counts for each slice the
free places of the slice's job queue (``JOB_QUEUE_DEPTH``, 6), starting
full, takes one when it issues a job to the slice and gets one back when
the slice pops a job from its queue. A slice with a credit can be chosen in
any cycle, so several of its jobs can be on their way at once, each with
its own carry read.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Signal
     - At the slice
     - Meaning
   * - ``job_valid``
     - input
     - a job for this slice, sent only against a credit
   * - ``job``
     - input
     - ``scan_job_t``, shared by all slices
   * - ``job_ready``
     - output
     - the job queue has room. It is high whenever the dispatcher holds a
       credit of the slice, and the dispatcher's checker asserts that every
       job is taken (``a_job_taken``)
   * - ``job_credit``
     - output
     - one place freed, a one-cycle pulse from a flop in the cycle after
       the pop

A job is chosen and issued in one cycle, built from the packet RAM in the
next, and leaves the dispatcher's four-entry job queue in the third, or
once its carry has come back. It leaves into one output register, which
drives the job bus of all slices, and reaches its slice in the cycle after.
The register keeps the queue's read select, which fans out to every bit of
the bus, away from the slices' inputs. A carry read leaves in that third
cycle and is answered about three cycles later, so a job with a carry
reaches its slice about seven cycles after issue. The slice pops it a cycle
later at the earliest, and the credit is counted two cycles after the pop,
so one credit comes round in about ten cycles. At the dispatcher's rate of
one job every two cycles five places keep a slice fed, and the sixth covers
a pop that waits a cycle for the cell walk. Jobs without a carry read come
round in six.

The dispatcher's job queue is shared by all slices and delivers in issue
order, so a job waiting for its carry holds the jobs behind it for up to
four cycles. Carry reads are pipelined and answered in order, so the jobs
behind it usually have their carry by then, and at one job every two
cycles the queue keeps pace (``dispatch_random`` measures 0.498 jobs a
cycle over ten slices and 0.495 over two, with carry reads, ``make test``).

The least-loaded choice compares no counts in the issue cycle. The load
order of every pair of slices is computed from the loads of the next cycle
and kept in registers, and a slice with a credit and a packet to take wins
when it goes before every other such slice. The choice is therefore as
exact as a compare of the current loads, with ties to the lower index.

A job that continues its flow takes the saved carry in the usual way. The
tags are saved at the job input, the tail bytes at the last window and the
lanes at the last step, so packets of other flows in flight between the two
packets leave them alone as long as none of them keeps a carry.

Memories
--------

Every table exists twice, once per epoch, in separate RAMs, so a load never
takes a read slot. Each lane has its own copy, because each does one lookup
per detector per cycle on single-port RAMs. The interface specification
(section Table memory) gives the bits of every table from the packed widths.
One lane and epoch holds 42.8 Mbit at full size and 4.8 Mbit in the
``make pnr`` build, so the full-size block needs about 428 MB of table SRAM
in 80 lane-epoch copies. The continuation table is the largest part (13.4
Mbit a lane), followed by the pair and output detectors, whose TriBiCa
levels and low slots cost more than their items. Arrays below 4,096 bits
(the smaller TriBiCa levels) are packed into wider RAM words, so the
``make pnr`` top is no longer millions of flops.

The packet buffer is 8 banks of 1,024 cells of 64 bytes (512 KB) plus the
cell links. A packet is named by its head cell and that cell's allocation
generation (``PKT_GEN_W``, 16 bits), which the free list bumps every time it
hands the cell out. A link that names a packet already released can only
match again after its head cell has been handed out 65,536 more times, and
since every reuse needs a whole packet to be stored, given its verdict and
freed, that takes far longer than a link request waits between the flow
tracker and the release scheduler. The flow tables are described in the
flow-tracking specification.

Every cycle the writer takes one bank and the readers (the ten engines and
egress) share the other seven, one read per bank and cycle. The writer
chooses the bank of the next cell a cycle ahead. It never chooses the bank
of the previous cell. It first spares the banks whose urgent engine reads
have waited longest (an engine is urgent when it is down to its last cell of
look-ahead), in three steps of 8, 4 and 2 cycles. Among the banks left it
prefers those with the fewest urgent reads, and among equal banks it goes
round-robin from the bank after the last one. An urgent read wins its bank
over egress, and urgent reads of one bank are served round-robin. The bank
of a cell is chosen two cycles before the cell is written, so a new urgent
read can still meet one write to its bank (two writes in a row never share a
bank). After that the writer goes elsewhere as long as some other bank can
take the write, and at most nine other engines are served ahead of the
read.

The wait comes first because the count alone is not enough when the urgent
reads are spread over two of three banks. For example, with four engines
waiting since eight cycles on bank 0 and five new ones on bank 1, a count
would write bank 0 every other cycle and its last engine would be served
after 12 cycles. The buffer checker asserts the 11-cycle bound of the
architecture on every urgent read. The bound is not proven for every spread
of urgent reads over the banks, because when every writable bank has reads
as old the writer still has to pick one of them. The largest wait that
``make test`` sees is 10 cycles (``buffer_contend``, ``buffer_two_banks``,
``buffer_three_banks`` and ``buffer_thin_bank``).

A frame start is taken only when the six banks with the fewest free cells
have room for a maximum-size frame and three cells more between them, the
admission rule of the interface specification (section Streams). The write
never waits inside a frame, so we hold the frame start instead. A frame
takes at most 145 cells, the head cell of the next frame included. To leave
free cells in only two banks it would have to empty the other six, which
hold more than that, so three banks keep free cells until the frame ends,
whatever banks its cells come from. At every choice the writer can then pass
over both the previous bank and the bank that the urgent reads wait on, and
the argument for the bound above applies to the whole frame. The rule takes
two cycles (each half of the banks is reduced to its two largest counts and
its total, then the halves are merged), so it misses the takes of the two
cycles before the frame start. The three cells above 145 cover those two and
leave a cell in the third bank at the frame's end. The buffer checker
asserts the rule at every frame start and three banks with free cells while
a frame is written.

With free cells in only two banks the writer would have to alternate
between them, each of them would serve reads only every other cycle, and
the last of ten urgent engines that start on the same cell would be served
only after about 19 cycles. Counting the banks that hold free cells at the
frame start is not enough, because a frame can use up a bank that had only
a few. ``buffer_thin_bank`` builds that case: banks 0 and 1 hold many free
cells and bank 2 only some, and a jumbo frame started there would write its
last cells alternately into banks 0 and 1. The rule holds such starts until
bank 2 has enough cells, and then ten urgent engines read every frame.

In normal traffic every packet is spread over the banks, so the free cells
stay spread too, and the rule costs little more than room for one frame.
With the free cells spread evenly it holds starts below about 197 free
cells, where room for the frame alone would need 145. It acts on its own
only when the packets still held leave most free cells in one or two banks.
``buffer_two_banks`` and ``buffer_one_bank`` build that case by freeing only
the packets that lie wholly in banks 0 and 1, or in bank 0. The writer also
holds a start while fewer than three banks have a cell ready in their
prefetch queues, and while fewer than 145 cells are free in the whole
buffer, on the count of the current cycle, so that the room a started frame
needs does not rest on the registered counts.

When a head cell could only come from the bank of the previous cell while
another bank has freed cells still in its fetch pipeline, the writer waits
the few cycles for that bank rather than repeat the bank. Inside a frame it
cannot wait, so it repeats the bank. With the admission rule this wait is
rare, and no test reaches it.

Capacities
----------

Every capacity is a package parameter, with a full-size and a ``make pnr``
value. The interface specification (section Limits) lists every one of them
with the name the compiler gives when it rejects an image. The fixed widths
of the step (one continuation row per state, 16 ranges per pair key, state
lists of 8 and suffix lists of 4) reject some legal rule sets, for example
33 unrelated parents that end in one chunk and branch to the same two next
chunks.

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
   * - Minimum-size packets per slice
     - one every ``max(1, ceil(L/4))`` cycles for ``L`` stream bytes, with 32
       packets between scan start and verdict. ``make test``
       (``slice_short_rate``) gives 2,000 one-cell frames of 0 to 18 payload
       bytes back to back and measures 0.433 packets a cycle, one per scan
       time (2.27 cycles a packet) plus 67 start slots for the chain
       handover, with 43 cycles of fixed scan overhead and at most 32
       packets in flight
   * - Chain handover
     - a continued flow's lane states and chunks are registered once
       between lanes, so no path runs from one lane's RAM into another
       lane's step. A packet that continues the flow scanned just before
       it on the same slice starts one cycle later. One flow alone on a
       slice takes ``ceil(L/4) + 1`` cycles a packet, 4 for 60-byte frames
       and 2,293 for 9,216-byte frames (``slice_handover_rate_minimum``,
       ``slice_handover_rate_jumbo``, ``make test``)
   * - Jobs per slice in the dispatcher
     - 64 places, above the 46 a slice holds (six queued, eight descriptors
       and 32 in flight). A place is freed at the verdict, which waits for
       the carry acknowledge
   * - Jobs to one slice
     - one a cycle while it has credits, six credits for its six queue
       places. The dispatcher issues one job every two cycles in all
       (``dispatch_random``, ``make test``)
   * - Packet buffer
     - 512 KB, 42 us at 100 Gb/s
   * - Admission reserve
     - one 9,216-byte frame (145 cells) and three cells, outside the two
       banks with the most free cells
   * - DRAM misses
     - 148.8 Mpps x 150 ns needs 23, 32 provided (flow tracker)
   * - Return slots
     - 64, one for every lookup admitted into the flow tracker and not yet
       finished: the index and cache stages, 32 parked misses and the
       packets joined to them, about 26 to 40 at 148.8 Mpps with 150 ns
       DRAM. A lookup is admitted only while a slot is free, so a burst
       beyond that waits in the descriptor queue and is never unordered
   * - Latency target
     - 1,200 cycles, last byte in to first byte out, 99.9th percentile,
       IMIX at 100 Gb/s over 1,024 flows
   * - Port budgets of a unit
     - 2,000 ps output delay and 800 ps input delay, maximum, at the
       2,500 ps clock (see `Timing sign-off`_)

Timing sign-off
---------------

The block is too large to lay out whole on our machines, so ``make pnr``
lays it out unit by unit, and every register of the block must lie in one
of those layout runs. No top-level assembly of the laid-out units is made.
The wires between units are therefore never placed or routed, and a path
from one unit to another is signed off in two halves and as a whole.

Each unit laid out alone is timed against port budgets that leave the wire
between two units a share of the cycle. On every connection between units
laid out apart, the source's output delay and the sink's input delay add up
to 2,800 ps, the period plus 300 ps. One SDC sets the same budgets on every
unit:

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 52

   * - Port
     - Maximum delay
     - Minimum delay
     - Left inside the unit
   * - Output
     - 2,000 ps
     - -50 ps
     - 500 ps after the clock, for a register and the buffers to its pin
   * - Input
     - 800 ps
     - 50 ps
     - 1,700 ps of logic before the first register
   * - Reset (``rst_n``)
     - 1,200 ps
     - 50 ps
     - 1,300 ps for the unit's own reset tree and the recovery time

The two halves of a connection take at most 2,200 ps together, which leaves
300 ps for the wire. In practice every unit output must come from a
register, and no path may run from an input straight to an output. For
example, the dispatcher's grant to a slice must leave the dispatcher from a
register, and the table manager's image words must leave it from
registers, so the fan-out to every lane's RAMs lies on the wire and in the
lanes' input logic. The synthesis results (section Port survey) list the
units whose ports do not yet follow this rule. A unit whose RAM macros give it a long clock tree counts
its budgets from the clock at its own registers rather than at the clock
port (see the synthesis results, section Port budgets).

The minimum delays meet on every connection. A source holds each output
until 50 ps after its clock, and the sink relies on exactly that. Every
unit also takes 30 ps of clock uncertainty on hold for the top-level clock
tree that no unit run contains, so a connection tolerates 60 ps of skew
between the clocks of its two ends. On setup that skew comes out of the
300 ps left for the wire. A path that runs from an input straight to an
output also needs 30 ps of delay inside the unit for hold, which the layout
cannot add on a path that already misses setup.

A unit's ``rst_n`` is the output of the block's reset synchronizer, a
register that reaches its own port within the 2,000 ps output budget. The
reset input delay of 1,200 ps leaves the block's reset tree 700 ps to reach
every unit, and each unit's layout buffers and times its own tree from the
port to every asynchronous clear, as recovery at the slow corner and
removal at the fast corner. Synthesis times data pins only, because the
reset net is unbuffered before placement. The synchronizer's own input is
the raw asynchronous reset and keeps a false path. Its first stage may go
metastable and is resynchronized by the second, whose input is still low
when the raw reset releases.

The paths between units are also timed whole, by the synthesis estimate of
the full top (``make synth``, run ``top``), and the paths across the engine
slice's border by the slice border run (``slice_border``), because the full
top keeps the slice as one module. A path between units is met only when
both halves meet their layout runs and the whole meets the estimate. The
estimate counts wires from the area rather than from a placement, so it is
no layout result.
