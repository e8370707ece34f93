Mangalia-DPI interface specification
====================================

Mangalia-DPI sits between a 100GbE MAC and the forwarding pipeline. Every
frame that enters on the ingress stream leaves on the egress stream unchanged,
or is dropped, after a verdict that depends on its headers, its flow and the
signatures found in its TCP or UDP payload. This document gives everything
that can be seen at the ports and registers. The flow tracker's behaviour is
specified in the flow-tracking specification, and the microarchitecture is
described in the microarchitecture document.

Widths below are those of the full-size build. The ``make pnr`` build
(``MGD_CFG_PNR``) has 2 engine slices and tables for 1,024 signatures, and the
widths that change are listed in `Build configurations`_.

Ports
-----

Every port is synchronous to ``clk`` (400 MHz). There is one reset.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Core clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset. Deassertion is synchronized inside
   * - ``time_ns``
     - in
     - 64
     - Free-running time in nanoseconds, sampled for timestamps. It must
       not decrease. Only its values are used, so it may advance faster
       than real time
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` is non-zero
   * - ``ingress_t*``
     - in
     - 512
     - AXI4-Stream from the MAC: ``tdata``, ``tkeep`` (64), ``tlast``,
       ``tuser`` (3), ``tvalid``, and ``tready`` (out)
   * - ``egress_t*``
     - out
     - 512
     - AXI4-Stream to the forwarding pipeline: ``tdata``, ``tkeep`` (64),
       ``tlast``, ``tuser`` (4), ``tvalid``, and ``tready`` (in)
   * - ``dram_*``
     - master
     - 256
     - AXI4 master to the flow table in DRAM, 40-bit address, 5-bit ID
   * - ``host_*``
     - master
     - 128
     - AXI4 master to host memory (table images, alert ring), 64-bit
       address, 4-bit ID
   * - ``csr_*``
     - slave
     - 32
     - AXI4-Lite register slave, 16-bit byte address

The AXI4 masters use the signal names of the AXI4 specification with the
prefix and an underscore (``dram_arvalid``, ``host_rdata``). They drive every
AXI4 signal except the optional ``lock``, ``cache``, ``prot``, ``qos``,
``region`` and ``user`` signals. Bursts are INCR with full-width beats.
The AXI4-Lite slave has ``awaddr``, ``awvalid``, ``awready``, ``wdata``,
``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``, ``bready``,
``araddr``, ``arvalid``, ``arready``, ``rdata``, ``rresp``, ``rvalid`` and
``rready``.

Streams
~~~~~~~

A frame is carried in 64-byte beats, with byte 0 of the frame in
``tdata[7:0]``. Every beat but the last has all ``tkeep`` bits set, and the
last beat's ``tkeep`` is a contiguous run from bit 0. The FCS is removed by
the MAC, so the packet sizes of 64 to 9,216 bytes on the wire are frames of
60 to 9,212 bytes on the stream. The MAC flags any other frame as a MAC
error, and the block itself classes a frame shorter than 60 or longer than
9,216 bytes as a MAC error. At 100 Gb/s a
frame of ``n`` stream bytes takes ``n + 24`` byte times on the wire (FCS,
preamble and minimum gap).

.. list-table:: ``tuser`` fields
   :header-rows: 1
   :widths: 20 15 65

   * - Stream
     - Bits
     - Meaning
   * - ingress
     - [1:0]
     - MAC port, valid on every beat, constant within a frame
   * - ingress
     - [2]
     - MAC error (bad FCS, runt, overrun), looked at on the last beat only
   * - egress
     - [1:0]
     - ingress port of the frame
   * - egress
     - [3:2]
     - status: 0 scanned with a pass verdict, with or without a match,
       1 scanned with an alert verdict, 2 not scanned

Ingress ``tready`` is low during reset, until the clears after reset have
ended (the flow index and the flow cache's tag rows, 131,072 and 1,024
cycles, or 1,024 and 256 in the ``make pnr`` build, and the release
scheduler's and the dispatcher's tables, 8,192 cycles each, see `Reset`_),
and while the six banks of the packet buffer with the fewest free cells
held fewer than 148 free cells between them two cycles before. That is room
for a 9,216-byte frame (145 cells of 64 bytes) and three cells more outside
the two banks with the most free cells, so the buffer always has room for a
frame that it starts. For example, with free cells in banks 0 and 1 only, a
frame start waits however many cells those two banks hold. This room is looked
at only before the first beat of a frame, and a frame once started is never
held. Inside a frame ``tready`` stays high, so the second beat of a
four-beat frame is taken in the cycle after its first. Frame starts are at
least two cycles apart, because the parser starts frames at most every two
cycles, so ``tready`` is low in the cycle after a one-beat frame. Nothing
else closes it. Descriptors wait for the flow tracker in a queue with one
entry for every buffer cell, so a slow flow tracker fills the packet buffer
and never holds ingress by itself. The MAC source is expected to hold a
frame while ``tready`` is low. Egress follows ``tready`` on every beat. Its
reads share the buffer's banks with the writer and with urgent engine reads,
so ``egress_tvalid`` can drop for one or more cycles between two beats of
one frame while ``tready`` is high, and the forwarding pipeline must accept
such a pause. This specification gives no bound on its length. Frames of
different flows can leave in a different order from the one they arrived in.
Frames of one flow leave in arrival order, also when the flow tracker's
fingerprints falsely match another flow's record. The one exception is a
packet that meets a fourth false match: it passes untracked, unordered
against its flow, and is counted as a collision (counter 33).

When the DRAM cannot keep up with the flow tracker's record reads (for
example new flows arriving faster than 32 misses at the DRAM's latency can
serve them), ingress goes through these steps:

#. Descriptors wait in the tracker's queue while their frames stay in the
   packet buffer, which fills. ``tready`` still follows only the frame rate.
#. Once the buffer's cells in use exceed ``OVERLOAD_THRESHOLD``, the
   overload policy applies both to arriving packets and to packets whose
   lookup misses the context cache at the tracker's head (see
   `Overload policy`_). Those take no DRAM read, so the backlog drains at
   the rate of cache lookups instead of DRAM reads.
#. ``tready`` drops only if admission refuses a frame start for want of room
   or of banks with free cells, and rises again as cells are freed.

Every frame the block accepts is sent or dropped with the counter of its
reason (the overload drops in counters 26 and 60), so the block loses
nothing uncounted. A frame the MAC cannot hand over while ``tready`` is low
is the MAC's to count.

Packet classes
--------------

The parser looks at the first 256 bytes of each frame and puts the frame in
one class. The class decides whether the payload is scanned.

.. list-table::
   :header-rows: 1
   :widths: 8 20 47 25

   * - Code
     - Class
     - Condition
     - Default action
   * - 0
     - TCP
     - IPv4 or IPv6, not a fragment, TCP, all lengths consistent
     - scanned
   * - 1
     - UDP
     - the same with UDP
     - scanned
   * - 2
     - not IP
     - EtherType (after the VLAN tags) is not IPv4 or IPv6, or the IP
       version field does not match
     - forward unscanned
   * - 3
     - not L4
     - IP, not a fragment, protocol is neither TCP nor UDP
     - forward unscanned
   * - 4
     - fragment
     - IPv4 with MF set or a non-zero fragment offset, or an IPv6 fragment
       header with either
     - forward unscanned
   * - 5
     - truncated
     - the frame ends inside a header
     - drop
   * - 6
     - bad length
     - a length field is inconsistent
     - drop
   * - 7
     - too deep
     - a third VLAN tag, a fifth IPv6 extension header, or a header that
       ends past byte 256
     - drop
   * - 8
     - MAC error
     - MAC error on the last beat
     - drop (fixed)

Classes 2 to 7 take their action from ``CLASS_ACTION``. Every class has its
own packet counter, and every drop is counted.

The parse runs in this order, and the first rule that applies decides the
class. ``n`` is the frame length and ``o`` the offset of the next header.

#. If the MAC error bit is set on the last beat, the class is MAC error.
#. Ethernet: 14 bytes. EtherType ``0x8100`` or ``0x88A8`` starts a 4-byte
   VLAN tag whose last two bytes are the next EtherType. A third tag is too
   deep. Each header is checked in turn: if it would end past byte 256 the
   frame is too deep, otherwise if it would end past ``n`` the frame is
   truncated.
#. EtherType ``0x0800`` is IPv4 and ``0x86DD`` is IPv6, anything else is not
   IP.
#. IPv4: the fixed 20 bytes are checked for depth and truncation, then the
   version must be 4 (else not IP) and IHL at least 5 (else bad length). The
   IHL*4 bytes with options are checked for depth and truncation. The total
   length must be at least IHL*4 and ``o + total length`` at most ``n``,
   else bad length. The IP end ``e`` is ``o + total length``. MF or a
   non-zero offset makes a fragment. Protocol 6 is TCP, 17 is UDP, others
   are not L4.
#. IPv6: the 40 bytes are checked for depth and truncation, the version must
   be 6 (else not IP), and ``o + 40 + payload length`` must be at most
   ``n`` (else bad length), which gives ``e``. Next headers 0 (hop-by-hop),
   43 (routing) and 60 (destination options) are ``8 * (ext_len + 1)``
   bytes long, and 44 (fragment) is 8 bytes. Each is checked for depth and
   truncation first at its 8-byte minimum and then at its full length, and
   must end at or before ``e`` (else bad length). A fifth
   extension header is too deep. A fragment header with a non-zero offset
   or M set makes a fragment. Next header 6 is TCP, 17 is UDP, and anything
   else is not L4.
#. TCP: the fixed 20 bytes are checked for depth and truncation, then the
   data offset must be at least 5 (else bad length). The ``4 * data offset``
   bytes are checked for depth and truncation and must end at or before
   ``e`` (else bad length).
#. UDP: the 8 bytes are checked for depth and truncation and must end at or
   before ``e``. The UDP length must equal ``e - o`` (else bad length).

The payload starts after the L4 header and ends at ``e``, so Ethernet padding
is not scanned. A TCP or UDP frame with an empty payload is scanned and gets
a pass verdict.

Descriptor fields seen in alerts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

IPv4 addresses are written as IPv4-mapped IPv6 addresses
(``::ffff:a.b.c.d``, so bits [127:32] are ``0x0000_0000_0000_0000_0000_ffff``).
The whole 5-tuple, the payload offset and length and the TCP fields are zero
for every class other than TCP and UDP. Such packets never reach the flow
tracker. Unscanned packets get a pass action with the forward status, or a
drop action with their drop reason. The timestamp is
``time_ns`` in the cycle the first beat is accepted.

Scanning
--------

The scanned stream of a packet is its payload, preceded by the valid carried
bytes of its flow when the packet continues an in-order TCP stream under the
same table image (the carry-in rules are in the flow-tracking specification).
A carry holds up to three bytes and a count of how many are valid, so the
stream starts with 0 to 3 carried bytes. Stream positions count from 0. ``c``
is the number of valid carried bytes and ``L`` the stream length, so the
payload is positions ``c`` to ``L-1``. When fewer than three carried bytes
are valid, every window that would start before the first valid byte is
masked, so no fill byte is ever part of a match.

Occurrences are found in the flow's in-order byte stream since its carry
chain began (the last packet that was scanned without an accepted carry-in),
so a long signature can start several packets back. An occurrence of
signature ``s`` (length ``len``, 1 to 128 bytes) whose last byte is at
position ``e-1`` of this packet's stream is an event ``(s, e - c)`` when
``e > c``. The value ``e - c`` is the end offset, between 1 and the payload
length. Occurrences that end inside the carried bytes belong to the previous
packet and are not reported again. Every occurrence is reported exactly once,
whether or not it overlaps, nests in or shares a prefix with another one.

Only TCP and UDP classes are scanned. Scan time is
``max(1, ceil(L / 4)) + SCAN_FIXED_CYCLES`` cycles for every payload,
whatever its contents. ``SCAN_FIXED_CYCLES`` is a constant of the build,
43 in the ``make pnr`` build. The full-size build has deeper detectors, so
its constant is larger. It can be read from ``SCAN_PROFILE`` and has not
been measured in simulation. The scan reads the payload from the buffer, so
a scanned packet's payload offset is at least 3 (every parsed TCP or UDP
payload starts at byte 42 or later).

A slice starts a packet every ``max(1, ceil(L / 4))`` cycles, whatever came
before it, and holds up to 32 packets between scan start and verdict. The
one exception is a packet that continues the flow of the packet the slice
scanned just before it (see `Carry within a slice`_). It starts one cycle
after that packet's last scan cycle, one start slot later than a packet of
another flow would, and its own scan cycles and scan time are unchanged. It
reads one buffer cell a cycle, and a packet needs every cell from its first
frame byte to its last stream byte, so a packet that needs more cells than
it has scan cycles is held to one cell a cycle instead. That only happens
for a payload of a few bytes that ends past the first cell (for example 3
payload bytes at offset 62, or 4 at offset 142).

Rules and verdict
~~~~~~~~~~~~~~~~~

Every signature has one rule, stored with it in the table image.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Meaning
   * - ``end_min``
     - 14
     - smallest end offset that qualifies
   * - ``end_max``
     - 14
     - largest end offset that qualifies. ``end_min = end_max = 0`` means
       the window is open
   * - ``protocols``
     - 2
     - bit 0 TCP, bit 1 UDP. The packet's protocol bit must be set
   * - ``port_groups``
     - 16
     - zero for any port, else at least one bit must be set in the packet's
       port-group mask
   * - ``prio``
     - 8
     - higher wins
   * - ``action``
     - 2
     - 0 pass, 1 alert, 2 drop, 3 drop-flow
   * - ``stat_group``
     - 5
     - statistics group counted when this signature decides the verdict

A rule written as an offset and depth (the occurrence must lie in
``[offset, offset + depth)`` of the payload) is stored as
``end_min = offset + len`` and ``end_max = offset + depth``. An occurrence
that began in an earlier segment then never qualifies for a closed window,
because its end offset is below ``len``.

The packet's port-group mask is computed once per packet from the 32 port
ranges of the image. Bit ``g`` is set when a valid range of group ``g``
holds the source port or the destination port (``lo <= port <= hi``).

An event qualifies when its protocol, port-group and window tests pass. The
verdict is the action of the qualifying event with the highest ``prio``.
Among events of equal ``prio`` the stronger action wins (drop-flow, drop,
alert, pass in that order), and among those the first in scan order decides.
A packet with no qualifying event gets pass, with ``matched``, ``prio``,
``deciding_sig`` and ``stat_group`` zero. Recorded events past the count
are zero.

Scan order sorts events by step position, then by detector kind, then by
signature ID. The step position of an occurrence ending at ``e`` is
``e - r`` with ``r = len mod 4``, or ``e - 4`` when ``len`` is a multiple of
4. For a short signature that is its first byte, for a signature with a
suffix it is the first suffix byte, and for a whole-chunk signature it is
the first byte of its last chunk. The detector kinds are ordered as follows.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Order
     - Kind
     - Signatures
   * - 0
     - short 1
     - length 1
   * - 1
     - short 2
     - length 2
   * - 2
     - short 3
     - length 3
   * - 3
     - suffix 1
     - length 4k + 1, k at least 1
   * - 4
     - suffix 2
     - length 4k + 2, k at least 1
   * - 5
     - suffix 3
     - length 4k + 3, k at least 1
   * - 6
     - whole chunks
     - length 4k, k at least 1 (4-byte signatures included)

A lane produces its events of one step in this order, so the event slots of
a lane are short 1, short 2, short 3, four slots of each suffix list and
eight slots of the state list (23 in all), and the four lanes of a cycle
follow stream order.

The verdict record keeps the first 16 qualifying events in scan order, each
as signature ID and end offset, and exact counts of all occurrences and of
all qualifying events. Nothing is lost when a packet has more events.

Table image
-----------

The host loads a table image into the idle epoch and the block switches to
it between packets. An image is a byte string in host memory. Word ``w`` is
bytes ``16w`` to ``16w + 15`` read as a little-endian 128-bit number. Every
item of every table fits one word, so item ``i`` of a table is word ``i`` of
that table's item section, with its packed fields from bit 0 up and the
unused high bits zero. The image has the same length for every rule set of
a build, because every table is written in full.

Layout
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Section
     - Words
     - Contents
   * - header
     - 4
     - see below
   * - seeds
     - 16
     - 8 seed slots of 32 bits for each of the 8 hashed detectors, four to
       a word. Detector ``d`` slot ``s`` is word ``4 + 2d + s / 4``, bits
       ``32 (s mod 4)``. Slots ``0`` to ``U-1`` seed the levels and slot
       ``U`` seeds the low-node tag. Unused slots are zero
   * - port ranges
     - 32
     - one range a word, ``{group[3:0], hi[15:0], lo[15:0], valid}`` from
       bit 36 down to bit 0
   * - hashed detectors
     - see below
     - detectors 0 to 7 in order, each as level sections 0 to ``U-1``, then
       the low section, then the items
   * - short 1
     - 256
     - one item a word, indexed by the byte value
   * - continuation
     - ``2^T``
     - one row a word, indexed by state
   * - range memory
     - ``2^R``
     - one range a word
   * - state lists
     - ``2^P``
     - one list entry a word
   * - suffix 1, 2 and 3 lists
     - ``2^Q1``, ``2^Q2``, ``2^Q3``
     - one list entry a word, the three memories in order
   * - trailer
     - 1
     - bits [31:0] hold the CRC-32, the rest is zero

The table ID is the one in ``table_id_e`` of the package. The table manager
broadcasts every word after the port ranges as a ``table_write_t`` with the
table ID, the section (level number, 14 for a low section, 15 for items)
and the word index inside the section. Seeds and port ranges are held by the
table manager itself.

.. list-table:: Tables
   :header-rows: 1
   :widths: 8 22 16 16 38

   * - ID
     - Table
     - Full size
     - ``make pnr``
     - Address
   * - 0
     - chunk detector
     - ``A`` = 15
     - 12
     - chunk ID
   * - 1, 2
     - short 2, short 3 detectors
     - 13, 13
     - 10, 10
     - short ID
   * - 3
     - pair detector
     - 16
     - 13
     - pair entry
   * - 4, 5, 6
     - suffix 1, 2, 3 detectors
     - 14, 13, 13
     - 11, 10, 10
     - suffix entry
   * - 7
     - output detector
     - 16
     - 13
     - output entry
   * - 8
     - short 1 table
     - 8
     - 8
     - byte value
   * - 9
     - continuation table (``T``)
     - 18
     - 15
     - state
   * - 10
     - range memory (``R``)
     - 15
     - 12
     - range
   * - 11
     - state list memory (``P``)
     - 15
     - 12
     - list entry
   * - 12, 13, 14
     - suffix list memories (``Q1``, ``Q2``, ``Q3``)
     - 14, 13, 13
     - 11, 10, 10
     - list entry

.. list-table:: Header
   :header-rows: 1
   :widths: 12 14 74

   * - Word
     - Bits
     - Field
   * - 0
     - [31:0]
     - magic ``0x4D474449``
   * - 0
     - [39:32]
     - format version, 2
   * - 0
     - [47:40]
     - build configuration, 0 full size, 1 ``make pnr``
   * - 0
     - [95:64]
     - image length in bytes, header and trailer included
   * - 0
     - [127:96]
     - number of signatures
   * - 1
     - [127:0]
     - geometry in bytes 0 to 15: signature ID width, state width, then
       the address widths of the chunk, short 2, short 3 and pair
       detectors, the range memory, the output detector, the suffix 1, 2
       and 3 detectors, the state list memory and the suffix 1, 2 and 3
       list memories, and in byte 15 the state list size in bits [7:4] and
       the suffix list size in bits [3:0] (``0x84``)
   * - 2
     - [31:0]
     - image serial, free for software, not checked
   * - 2, 3
     - other bits
     - zero

The image is 11,260,752 bytes in the full-size build and 1,377,104 bytes in
the ``make pnr`` build.

The CRC-32 is the IEEE 802.3 CRC (reflected, polynomial ``0xEDB88320``,
initial value and final XOR ``0xFFFFFFFF``, as zlib computes it) over every
byte before the trailer. The table manager rejects an image when the magic,
version or configuration differs, when any geometry byte differs from the
build's, when the header length differs from ``TABLE_LEN`` or from the length
the geometry gives, when the CRC differs, or when a host read returns an
error. A rejected image changes no table that a packet uses.

The checks run in a fixed order, and the first fault decides the result. A
``TABLE_LEN`` below 32 or not a multiple of 16 gives 4 with no read. A host
read error on any beat gives 6. Header word 0 is checked for magic and
version (2), then the configuration and geometry (3), then the header length
against ``TABLE_LEN`` and the geometry (4). The CRC (5) is checked after the
trailer. Once a fault is found, outstanding bursts are drained and no further
word is written. When ``TABLE_LEN`` differs from the build's image length,
only the first two header words are read. When ``TABLE_LEN`` is right but
the header is not, up to 2 KB of the image (128 words) may already be
requested when the header is checked. No read goes past ``TABLE_LEN``. The
idle epoch counts as invalid from its first written word until a good load
completes.

TriBiCa detectors
~~~~~~~~~~~~~~~~~

The chunk, short 2, short 3, pair, suffix and output detectors are
trie-bitmap minimal perfect hashes, as in the TriBiCa paper ("A 10-Gbps
High-Speed Single-Chip Network Intrusion Detection and Prevention System",
sections IV and V). A detector with address width ``A`` has
``U = (A - 3) / 2`` (integer division) aggregated levels of 4-ary nodes and
one level of compressed low nodes of ``2^c`` items, ``c = A - 2U``. So the
13-bit detectors have 5 levels and low nodes of 8 items, and the 16-bit
ones have 6 levels and low nodes of 16 items.

Each level ``l`` has ``4^l`` nodes of ``2^(A + 1 - 2l)`` bins, so
``2^(A+1)`` entries in all. An entry has a data bit (some item of the node
falls in this bin) and a 2-bit next-node field (the child that holds every
item of this bin). In the image an entry is 4 bits, data bit in bit 0,
next-node in bits [2:1], bit 3 zero, 32 entries to a word, entry ``i`` at
word ``i / 32`` bits ``4 (i mod 32)``. Entry index is
``node * 2^(A + 1 - 2l) + bin``.

The low section has ``2^A`` slots of 32 bits, four to a word, slot ``i`` at
word ``i / 4``, bits ``32 (i mod 4)``. A slot has a 16-bit tag in bits
[15:0] and a valid bit in bit 16. Low node ``n`` owns slots ``n * 2^c`` to
``n * 2^c + 2^c - 1``. The item section has ``2^A`` items.

Keys are at most 32 bits and are zero-extended. The level hash is

.. code-block:: text

   hash(key, seed):
     x = key ^ seed
     x = x + (x << 10)      all arithmetic modulo 2^32
     x = x ^ (x >> 6)
     x = x + (x << 3)
     x = x ^ (x >> 11)
     x = x + (x << 15)
     x = x ^ (x >> 13)
     return x

A lookup walks the levels, then compares tags in the low node, then compares
the whole key with the item.

.. code-block:: text

   node = 0
   for l in 0 .. U-1:
     bin = hash(key, seed[l]) >> (32 - (A + 1 - 2l))
     entry = level[l][node * 2^(A + 1 - 2l) + bin]
     if entry.data == 0: miss
     node = node * 4 + entry.next
   tag = hash(key, seed[U]) >> 16
   find s in 0 .. 2^c - 1 with low[node * 2^c + s] valid and its tag == tag
   if there is none: miss
   address = node * 2^c + s
   if item[address].key != key: miss
   hit: address and item[address]

The compiler leaves at most one matching tag in a low node, and draws a new
seed for a level when it cannot partition a node of that level. The address
of a hit is the item's ID (chunk ID, short ID).

Keys and items
~~~~~~~~~~~~~~

Bytes are taken in stream order, the first byte in the lowest bits. Fields
are listed from bit 0 up with their full-size widths. ``S`` is the
signature ID width (13), ``T`` the state width (18), ``C`` the chunk address
width (15) and ``H`` the wider of the short 2 and short 3 address widths
(13). The ``make pnr`` widths follow from the same fields.

.. list-table::
   :header-rows: 1
   :widths: 16 28 44 12

   * - Table
     - Key
     - Item fields from bit 0
     - Bits
   * - chunk
     - 4 bytes
     - key 32, ``start`` 1, ``state`` ``T``
     - 51
   * - short 2, short 3
     - 2 or 3 bytes
     - key 24 (upper byte zero for short 2), output
     - 99
   * - short 1
     - the byte (direct index)
     - output
     - 75
   * - pair
     - ``prev_id | cur_id << C``
     - key ``2C``, ``two_valid`` 1, ``two_state`` ``T``, ``range_base`` 15,
       ``range_count`` 5
     - 69
   * - range
     - none
     - ``lo`` ``T``, ``hi`` ``T``, ``target`` ``T``
     - 54
   * - continuation
     - none
     - ``valid`` 1, ``chunk`` 32, ``child`` ``T``
     - 51
   * - output
     - the state
     - key ``T``, ``list_base`` 15, ``list_count`` 4
     - 37
   * - suffix ``j``
     - ``state | short << T``
     - key ``T + H``, ``list_base`` 14, ``list_count`` 3
     - 48
   * - list entry
     - none
     - ``sig`` ``S``, rule 61
     - 74

An output is ``valid 1, sig S, rule 61``. The rule fields from bit 0 are
``end_min``, ``end_max``, ``protocols``, ``port_groups``, ``prio``,
``action`` and ``stat_group``, as in `Rules and verdict`_. A chunk item's
``start`` bit says that the chunk is the first chunk of some signature of 4
or more bytes, and ``state`` is then its one-chunk state. A suffix key's
``short`` is the byte for ``j = 1`` and the short ID of the suffix bytes for
``j = 2, 3``. A list is ``list_count`` consecutive entries from
``list_base`` in the list memory of its kind, ordered by signature ID.
Unused items and rows are zero.

Chain states
~~~~~~~~~~~~

A signature of ``len`` bytes is split into ``len / 4`` chunks and a suffix of
``len mod 4`` bytes. Signatures of 1 to 3 bytes are short strings and have
no chunk. Each prefix of one or more whole chunks of a signature is a chain
state, so the states are the nodes of an Aho-Corasick automaton over chunks.
The failure parent of a state is its longest proper chunk-suffix that is
also a state, or the root. The compiler numbers the states from 0 in the
preorder of a depth-first walk of this failure tree. Every state that ends
in a state ``Q`` (``Q`` included) is then in the range ``[Q, Q + n - 1]``,
where ``n`` is the size of ``Q``'s subtree. The root has no number, and a
lane at the root has its state valid bit clear, because all ``2^T`` numbers
are states.

Lane ``a`` of a scan engine sees stream positions ``4t + a`` and holds the
longest chain state that ends at its last chunk, and that chunk's ID
(``prev``, none when the chunk is not in the chunk detector). At each
position ``p`` with ``p + 4 <= L`` it steps with the chunk ``cur`` of bytes
``p`` to ``p + 3``. The first rule that applies gives the new state.

.. code-block:: text

   step(state, prev, cur):
     hit = chunk detector lookup of cur              may miss
     if state is not ROOT and cont[state].valid and cont[state].chunk == cur:
       return cont[state].child                       continuation
     if prev and hit and the pair detector holds (prev, hit.id) as e:
       for i in 0 .. e.range_count - 1:               innermost first
         r = range[e.range_base + i]
         if state is not ROOT and r.lo <= state <= r.hi:
           return r.target                            range
       if e.two_valid: return e.two_state             two-chunk default
     if hit and hit.start: return hit.state           one-chunk default
     return ROOT

After the step ``prev`` becomes ``hit.id``, or none on a miss. The
continuation row of a state holds one of its children, which is always the
deepest successor. The ranges of a pair key ``(p, c)`` cover every state
that ends in a state ``Q`` of two or more chunks that has a child through
``c``, with that child as the target, innermost first. The range of ``Q``
decides the states of ``Q``'s subtree that lie outside the subtrees of
deeper such states, and the compiler leaves it out when every one of them,
``Q`` included, holds ``c`` in its own continuation row. So a run of one
chunk (``0x90`` repeated) needs one range, for the state of the longest run.
Where a state has several children, the compiler puts in the continuation
row a child whose range this saves, and among those the one whose key
carries the most ranges, so that keys stay balanced. A pair key exists only
when it has ranges or a two-chunk state, so signatures that share their
endings after unrelated prefixes (``user.php?`` and ``auth.php?``) use
neither ranges nor extra keys.

The chunk detector holds only the chunks that some key needs: every first
chunk, the second chunk of every two-chunk prefix, and both chunks of every
pair key with ranges. A deeper chunk is checked by the continuation row
alone, so it has no chunk ID.

Outputs
~~~~~~~

Outputs are looked up from states that the step has already produced, so
they never sit in the loop.

- After every step whose new state is not the root, the output detector is
  looked up with the new state. Its list holds every whole-chunk signature
  (4-byte signatures included) that ends at this state, nested ones
  included: the state's own signature and those of every state on its
  failure chain. Each entry is an event of kind 6 ending at ``p + 4``.
- At every position ``p`` and for ``j = 1, 2, 3`` with ``p + j <= L``, when
  the lane's state before the step is not the root, the suffix ``j``
  detector is looked up with that state and the short ID of bytes ``p`` to
  ``p + j - 1`` (the byte itself for ``j = 1``, none when the short detector
  misses). Its list holds every signature of ``4k + j`` bytes whose chunks
  form a state on the failure chain of the lane's state and whose suffix is
  those bytes. Each entry is an event of kind ``2 + j`` ending at ``p + j``.
- At every position ``p`` the short 1 table is read with byte ``p``, and
  for ``j = 2, 3`` with ``p + j <= L`` the short ``j`` detector is looked
  up with bytes ``p`` to ``p + j - 1``. A valid output is an event of kind
  ``j - 1`` ending at ``p + j``.

Every event ending at ``e <= c`` is dropped. A state list holds at most 8
entries and a suffix list at most 4. States and suffix keys with equal lists
can share one list. Each occurrence starts at exactly one alignment, so
exactly one lane reports it.

Limits
~~~~~~

The compiler rejects a rule set that does not fit, and names the first
limit it exceeds with the key or state at fault. No image is written for a
set that does not fit.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 38

   * - Limit
     - Full size
     - ``make pnr``
     - Rejected as
   * - signatures, IDs below
     - 8,192
     - 1,024
     - ``signature count``, ``signature ID``
   * - signature length
     - 1 to 128
     - 1 to 128
     - ``signature length``
   * - two signatures of the same bytes
     - none
     - none
     - ``duplicate signature``
   * - ``end_max`` of a window
     - 16,383
     - 16,383
     - ``window``
   * - port ranges
     - 32
     - 32
     - ``port ranges``
   * - chain states
     - 262,144
     - 32,768
     - ``chain states``
   * - chunk detector keys
     - 32,768
     - 4,096
     - ``chunk detector size``
   * - short 2, short 3 detector keys
     - 8,192 each
     - 1,024 each
     - ``short2 detector size``, ``short3 detector size``
   * - pair keys
     - 40,960
     - 5,120
     - ``pair detector size``
   * - ranges of one pair key
     - 16
     - 16
     - ``ranges per key``, with the key's chunks
   * - range memory
     - 32,768
     - 4,096
     - ``range memory``
   * - output detector keys (states with outputs)
     - 65,536
     - 8,192
     - ``output detector size``
   * - suffix keys, lengths 1, 2, 3
     - 16,384, 8,192, 8,192
     - 2,048, 1,024, 1,024
     - ``suffix1 detector size`` (and 2, 3)
   * - entries of one state list
     - 8
     - 8
     - ``state list``, with the state
   * - entries of one suffix list
     - 4
     - 4
     - ``suffix list``, with the state and suffix bytes
   * - state list memory
     - 32,768
     - 4,096
     - ``state list memory``
   * - suffix list memories, lengths 1, 2, 3
     - 16,384, 8,192, 8,192
     - 2,048, 1,024, 1,024
     - ``suffix1 list memory`` (and 2, 3)
   * - a detector that no seed partitions
     - 64 seeds a level
     - 64 seeds a level
     - ``chunk partition`` (and the other detectors)

The step compares every candidate in one cycle, so one continuation row per
state, 16 ranges per key and the list sizes are fixed. For example, 33
unrelated parents that end in the same chunk and each branch to the same
two next chunks need at least 17 ranges on one key, and the runs of ``0x90``
of 4 to 36 bytes put 9 signatures in the list of the 36-byte state. Both
are rejected. The output and suffix detectors count flattened keys, so a
signature that ends inside many states costs a key in each. For example,
``EVIL`` together with 8,191 signatures of 128 bytes that hold ``EVIL`` in
every second chunk needs 131,057 output keys and is rejected, and so is the
same set with ``EVILx`` for the suffix 1 detector. A window with depth 0 and
a non-zero offset is kept and never qualifies.

Table memory
~~~~~~~~~~~~

Every lane of every slice holds every table, once per epoch. The RAM bits of
one lane and epoch follow from the packed widths above. A hashed detector
needs ``U * 2^(A+1)`` level entries of 3 bits, ``2^A`` low slots of 17 bits
and ``2^A`` items.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Table
     - Full size (bits)
     - ``make pnr`` (bits)
   * - chunk detector
     - 3,407,872
     - 364,544
   * - short 2 and short 3 detectors
     - 2,392,064
     - 268,288
   * - pair detector
     - 7,995,392
     - 851,968
   * - suffix 1, 2 and 3 detectors
     - 3,112,960
     - 315,392
   * - output detector
     - 5,898,240
     - 638,976
   * - short 1 table
     - 19,200
     - 18,432
   * - continuation table
     - 13,369,344
     - 1,572,864
   * - range memory
     - 1,769,472
     - 184,320
   * - state and suffix list memories
     - 4,849,664
     - 581,632
   * - one lane and epoch
     - 42,814,208
     - 4,796,416
   * - whole block (4 lanes, 2 epochs, 10 or 2 slices)
     - 3,425,136,640
     - 76,742,656

The whole full-size block holds about 428 MB of matching tables. These are
the packed widths only. The RAM bits after synthesis are reported by
``make synth``.

Carry between packets
~~~~~~~~~~~~~~~~~~~~~

The carry of a flow holds its last three stream bytes and how many of them
are valid (0 to 3), and for each alignment ``k`` (0 to 3) the chain state
and the last chunk ID of the lane that ended at that alignment. It is tagged
with the TCP sequence number that follows the packet and the 16-bit image
generation. A SYN and a new flow give a carry with no valid byte, and a
stream shorter than three bytes leaves as many valid bytes as it has. A
window that starts before the first valid byte is masked, so a first segment
that starts with a signature's last byte never matches against invented
bytes. Fewer than three valid bytes can only follow a stream with no whole
chunk, so every lane of such a carry is at the root.

The alignment of stream position ``p`` is ``(start + p) mod 4``, where
``start`` is the TCP sequence number of stream position 0, so lane ``a``
serves alignment ``(start + a) mod 4`` and starts with that alignment's
state and chunk. A lane that completes no chunk in a packet carries its
incoming state and chunk on unchanged. A carry-in is used only when its
sequence tag equals the packet's sequence number and its image generation
equals the one of the packet's epoch. Otherwise the lanes start at the root
with no carried bytes, and ``CARRY_MISMATCH`` counts a carry that was
offered and refused.

Outputs are looked up from the new state of every step, so a whole-chunk
signature that ends on the last byte of a packet is reported by that packet,
and the next packet, which starts from the carried state, never reports it
again. A suffix or short signature that ends on the last byte is reported in
the same way, by the lookup at its own position.

In ``carry_t`` the bytes are in stream order with the oldest valid byte in
bits [7:0], ``byte_count`` the number of valid bytes and unused bits zero.
Lane carry ``k`` belongs to the lane whose chunks start at positions ``p``
with ``(start + p) mod 4 = k``. A lane at the root has ``state_valid``
clear and ``state`` zero. ``last_chunk_valid`` is clear whenever the lane's
last chunk is not in the chunk detector or the lane has seen no chunk, and
``last_chunk`` is then zero.

Carry write and acknowledge
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Inside the block a slice writes the carry-out of every job with
``carry_out_en`` set to the flow tracker, which stores it in the flow's
context entry and then acknowledges it to the dispatcher. The dispatcher
holds the flow from the job until that acknowledge, so a job of the same
flow on another slice always reads the carry the flow wrote last.

Every job carries a tag, which the dispatcher gives it: the slice and the
job's place among the ``SLICE_JOBS`` (64) places the dispatcher keeps for
that slice. The slice returns the tag with the carry-out, the carry pacer
and the tracker pass it on unchanged, and the acknowledge brings it back.
The dispatcher then clears the pending flag of that place by its index. No
unit compares an acknowledge with the packet IDs of the jobs in flight.

.. list-table::
   :header-rows: 1
   :widths: 34 14 14 38

   * - Signals
     - From
     - Type
     - Meaning
   * - ``job.tag``
     - dispatcher
     - ``job_tag_t``
     - place of the job: ``slice`` (``SLICE_W`` bits, 4 at full size and 1
       in the ``make pnr`` build) and ``index`` (``JOB_INDEX_W``, 6 bits)
   * - ``carry_valid``, ``carry_id``, ``carry_tag``, ``carry``
     - engine slice
     - ``pkt_id_t``, ``job_tag_t``, ``carry_t``
     - carry-out of one job, a one-cycle pulse after its last event stage,
       with the job's packet ID and tag
   * - ``carry_write_valid[s]``, ``carry_write_id[s]``,
       ``carry_write_tag[s]``, ``carry_write[s]``
     - carry pacer
     - per slice
     - the same write, paced to at most one every ``SLICES + 1`` cycles per
       slice, into the tracker's holding register of slice ``s``. The pacer
       queues up to ``SLICE_JOBS`` writes of its slice in a RAM, one for each
       job place, because a place is freed only after its write's
       acknowledge and the slice has no ready for its carry-out
   * - ``carry_ack_valid``, ``carry_ack_id``, ``carry_ack_tag``,
       ``carry_ack_flow``
     - flow tracker
     - ``pkt_id_t``, ``job_tag_t``, ``flow_handle_t``
     - the write is in the carry array, two cycles after it leaves its
       holding register. At most one acknowledge a cycle, with the write's ID
       and tag as they came in

A place is taken when the dispatcher issues the job and freed when the
job's verdict is taken. The dispatcher lets a slice give up a verdict only
once the acknowledge of that job has come, so a place is freed only after
both, and a late acknowledge never names a place that a newer job has
taken. The dispatcher's checker asserts both rules
(``a_place_freed_after_ack``, ``a_ack_names_pending_place``). Acknowledges
of one slice come in the order of its jobs, and those of different slices
can interleave in any order.

Carry within a slice
~~~~~~~~~~~~~~~~~~~~

A slice keeps the carry-out of the last job it took with ``carry_out_en``
set as its saved carry. The tags and byte count are saved as the job is
taken, the tail bytes at its last window and each lane's state and last
chunk ID in registers of the lane after its last step. Every job with
``carry_out_en`` set overwrites the saved carry, and jobs without it leave
it alone.

The dispatcher sets ``job.continue_flow`` when it gives a slice the next
packet of the flow whose carry the slice still holds. It decides this by
flow, from its own record of the slice's jobs, and never from the carry
tags. Such a job is scanned from the saved carry and its ``carry_in`` is
ignored. The saved tags are still checked as a carry-in would be, so a
sequence or generation mismatch starts the lanes at the root and counts in
``CARRY_MISMATCH``. A job without ``continue_flow`` uses its ``carry_in``,
even when the saved carry's tags would pass. For example, if a slice ends
F.P1, then scans two packets of flow G whose sequence numbers happen to end
where F.P2 begins, F.P2 is not continued. It waits for the acknowledge of
F.P1's carry write and is scanned from the tracker's copy, never from G's
lanes.

Every lane's saved state and chunk is rotated from the alignment of the
packet that saved it to that of the continuing packet, so it goes to
another lane. It passes through the lane's register on the way, so a
continuing packet that directly follows the packet that saved the carry
starts one cycle after that packet's last scan cycle. The whole packet moves
by the cycle, its pair lookups included, so the pair key of its first chunk
still sees the saved last chunk ID. For example, with the signatures
``ABCDEFGH`` and ``ZZZZABCDQQQQ``, a packet ending in ``ZZZZABCD`` followed
on the same slice by one starting with ``EFGH`` matches ``ABCDEFGH``
through the pair entry (``ABCD``, ``EFGH``). A continuing packet that
follows a packet without carry-out, or a gap, starts in its usual slot.

Table load and epochs
---------------------

Software writes ``TABLE_ADDR`` and ``TABLE_LEN`` and sets ``TABLE_CTRL.start``.
The table manager reads the image with 128-bit bursts that do not cross a
4 KB boundary, checks it as it streams, and writes every word into the idle
epoch of every slice. A load into an epoch waits until no packet still uses
that epoch. A good image becomes the active epoch between packets, and the
image generation (``TABLE_STATUS[31:16]``) is incremented. Each engine stamps
the active epoch on a packet in the cycle its job handshake completes, and
every lookup of that packet uses that epoch. A bad image sets ``TABLE_STATUS.result`` and the
load-error interrupt, and leaves the active epoch in use.

Until the first good image, no packet is scanned. TCP and UDP packets are
then handled by the overload policy and counted as ``NO_TABLE``. The same
holds while ``CONTROL.enable scanning`` is clear.

.. list-table:: ``TABLE_STATUS.result``
   :header-rows: 1
   :widths: 10 90

   * - Code
     - Meaning
   * - 0
     - no load since reset
   * - 1
     - good image, switched
   * - 2
     - bad magic or format version
   * - 3
     - configuration or geometry differs from the build
   * - 4
     - length differs from ``TABLE_LEN`` or from the geometry
   * - 5
     - CRC mismatch
   * - 6
     - host read error

Overload policy
---------------

The buffer's count of cells in use includes the cell that it takes ahead
for the next beat, so a packet of N cells alone in an empty buffer counts
N + 1 and is not scanned at a threshold of N. When the count is above
``OVERLOAD_THRESHOLD``, packets stop being scanned in two places:

* At arrival. A TCP or UDP packet whose descriptor enters the flow
  tracker's queue while the buffer is past the threshold is not scanned. It
  is counted in counter 26 when dropped, and in counter 25 when it is
  released for egress. The packet is still looked up and linked behind the
  earlier packets of its flow, so its flow's drop-flow flag or dropped range
  can drop it after all. It is then counted in counter 38 or 37 only.
* At the flow tracker's head. A packet whose lookup misses the context
  cache on its last candidate (no other record of the packet's index rows
  and stash with its fingerprint is left to try), looked up while the
  buffer is past the threshold, is not scanned either, and takes no DRAM
  read and no cache entry. A new flow is treated the same way. It is
  counted in counter 59
  when forwarded and in counter 60 when dropped. Order is kept, because a
  flow with a packet still in the block always holds its cache entry, so
  such a packet has no earlier packet of its flow in flight. A miss on an
  earlier candidate reads its record as usual, because the flow's own
  record may be a later candidate that is cached with a packet in scan.

With ``CONTROL.fail_closed`` clear the packet is forwarded with status 2 (not
scanned), and with the bit set it is dropped. Both places read the bit when
they decide. A packet that is not scanned leaves its flow's sequence and
carry unchanged, and it never produces an alert record, because it has no
scan verdict.

The second place is what lets the buffer drain when the DRAM is slow. For
example, with 32 misses outstanding at 400 ns a miss each, lookups that miss
run at about 80 million a second, below the 148.8 Mpps of new flows of
minimum-size frames. Without the check at the head, the packets past the
threshold would still wait behind thousands of queued descriptors that each
need a DRAM read, and the buffer would fill.

Registers
---------

Registers are 32 bits, at byte addresses. Unlisted addresses read zero and
ignore writes, a write whose ``wstrb`` is not all ones is ignored, and every
access gets an OKAY response. A field without a stated reset value resets
to 0. The C header ``include/mgd_regs.h`` holds the same map.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - ``0x4D474401``
   * - 0x004
     - ``CONFIG``
     - RO
     - [7:0] slices, [15:8] build configuration, [23:16] signature ID
       width
   * - 0x008
     - ``CONTROL``
     - RW
     - [0] enable scanning (reset 1), [1] fail_closed (reset 0)
   * - 0x00C
     - ``STATUS``
     - RO
     - [0] ready, set once the clears after reset have ended (flow index
       and tag rows 131,072 and 1,024 cycles, 1,024 and 256 in the
       ``make pnr`` build, release scheduler and dispatcher 8,192 each),
       [1] active epoch, [2] image valid, [3] load busy
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - [0] load done (good image), [1] load error (rejected image), [2] alert
       records written, [3] alert dropped
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - same bits, reset 0
   * - 0x018
     - ``CLASS_ACTION``
     - RW
     - bit ``k`` for class ``k`` (2 to 7): 1 drop, 0 forward unscanned.
       Reset ``0xE0``
   * - 0x01C
     - ``OVERLOAD_THRESHOLD``
     - RW
     - [13:0] cells in use, the cell taken ahead for the next beat
       included, reset 7,168. At 8,192 the policy never applies
   * - 0x020
     - ``FLOW_SEED0``
     - RW
     - seed of the left-row flow hash, reset ``0x9E3779B9``
   * - 0x024
     - ``FLOW_SEED1``
     - RW
     - seed of the right-row flow hash, reset ``0x85EBCA6B``
   * - 0x028
     - ``FLOW_SEED2``
     - RW
     - seed of the fingerprint hash, reset ``0xC2B2AE35``
   * - 0x02C
     - ``FLOW_TIMEOUT``
     - RW
     - idle time after which a flow record counts as free, in units of
       2^20 ns
   * - 0x030
     - ``TABLE_ADDR_LO``
     - RW
     - image address [31:0], 16-byte aligned
   * - 0x034
     - ``TABLE_ADDR_HI``
     - RW
     - image address [63:32]
   * - 0x038
     - ``TABLE_LEN``
     - RW
     - image length in bytes, a multiple of 16
   * - 0x03C
     - ``TABLE_CTRL``
     - WO
     - [0] start
   * - 0x040
     - ``TABLE_STATUS``
     - RO
     - [3:0] result, [8] busy, [31:16] image generation
   * - 0x050
     - ``RING_BASE_LO``
     - RW
     - alert ring address [31:0], 64-byte aligned
   * - 0x054
     - ``RING_BASE_HI``
     - RW
     - alert ring address [63:32]
   * - 0x058
     - ``RING_SIZE``
     - RW
     - [16:0] ring entries, a power of two from 4 to 65,536, reset 0
       (alerts off)
   * - 0x05C
     - ``RING_PRODUCER``
     - RO
     - [15:0] entry after the last published record, 0 while
       ``RING_SIZE`` is 0
   * - 0x060
     - ``RING_CONSUMER``
     - RW
     - [15:0] next entry software reads
   * - 0x064
     - ``COALESCE_COUNT``
     - RW
     - [15:0] published records that raise ``IRQ_STATUS[2]``, reset 1,
       0 turns the count off
   * - 0x068
     - ``COALESCE_TIME``
     - RW
     - ns from the first unsignalled record to ``IRQ_STATUS[2]``, reset 0
       (off)
   * - 0x070
     - ``COUNTER_CLEAR``
     - WO
     - [0] clear every counter and the scan profile
   * - 0x080
     - ``SCAN_PROFILE``
     - RO
     - [15:0] smallest and [31:16] largest value of scan cycles less
       ``max(1, ceil(L / 4))`` over the packets scanned since clear (0xFFFF
       and 0 before the first)
   * - 0x090
     - ``FLOW_TABLE_BASE_LO``
     - RW
     - DRAM address of the flow table [31:0], 64-byte aligned
   * - 0x094
     - ``FLOW_TABLE_BASE_HI``
     - RW
     - DRAM address of the flow table [39:32]
   * - 0x098
     - ``FLOW_SWEEP_INTERVAL``
     - RW
     - cycles between two index entries of the flow table sweep, reset 64,
       0 stops it (the sweep also stops while ``FLOW_TIMEOUT`` is 0)
   * - 0x1000
     - counters
     - RO
     - 64-bit counters, counter ``i`` low word at ``0x1000 + 8i``, high
       word at ``0x1004 + 8i``

Reading a counter's low word latches its high word, so a low read followed
by a high read gives one consistent value. Counters wrap at 2^64.

The flow seeds reset to three different values, so the two rows of a flow
differ and the index spreads flows before software writes its own seeds.
Software should write random seeds before it opens ingress, so that outside
senders cannot aim flows at one row. A seed must not change while flows are
live, because the index would no longer find them.

Every way a packet can be dropped has a counter: a MAC error (8 to 11), a
class action (29), the overload policy (26), no valid image (28), a drop or
drop-flow verdict (23 and 24), the flow's drop-flow flag (38) and its dropped
range (37). Alert records have their own drop counters (32 and 54).

.. list-table:: Counters
   :header-rows: 1
   :widths: 14 86

   * - Index
     - Counts
   * - 0 to 3
     - frames received, per port, MAC errors included
   * - 4 to 7
     - frames sent, per port
   * - 8 to 11
     - frames dropped for a MAC error, per port (also counted in class 8)
   * - 12 to 20
     - frames of each class, class code order
   * - 21 to 24
     - scan verdicts pass, alert, drop, drop-flow (a drop-flow packet is
       itself dropped and counted here, not under 38)
   * - 25
     - packets forwarded unscanned by the overload policy at arrival,
       counted at release, so a packet that its flow then drops is counted
       under 37 or 38 instead
   * - 26
     - packets dropped by the overload policy
   * - 27
     - packets forwarded unscanned with no valid image, counted at release
       like counter 25
   * - 28
     - packets dropped with no valid image
   * - 29
     - packets dropped by a class action
   * - 30
     - carries refused (``CARRY_MISMATCH``)
   * - 31
     - alert records published
   * - 32
     - alert records dropped on a full ring or with the ring off
   * - 33
     - flow records replaced, and packets passed untracked for want of a
       record or after a fourth false match (collisions)
   * - 34 to 37
     - TCP gaps, retransmissions and overlaps at lookup, and completions
       turned into drops because they overlap the flow's dropped range
   * - 38
     - packets dropped by a flow's drop-flow flag
   * - 39
     - qualifying events not recorded (past the 16th)
   * - 40, 42 to 53
     - flow tracker counters, named in the flow-tracking specification
   * - 41
     - flow hits: tracked packets whose flow record was found in the
       context cache without a DRAM read, each counted once. A packet that
       waited for a record read (it opened or joined a miss) is not a hit
   * - 54
     - alert records dropped because the record queue was full
   * - 55
     - alert write responses with an error (``SLVERR`` or ``DECERR``)
   * - 56
     - flow records read from DRAM with an error response, each then
       restarted as a new flow
   * - 57
     - flow record write-backs answered with an error response
   * - 58
     - flow context cache entries freed by the aging sweep
   * - 59, 60
     - packets that missed the flow context cache on their last candidate,
       or started a new flow, while the buffer was past
       ``OVERLOAD_THRESHOLD`` and took the overload policy at the flow
       tracker, forwarded unscanned (59) or dropped (60)
   * - 61
     - flows restarted because their record's last write-back was answered
       with an error response
   * - 64 to 95
     - packets decided by each statistics group. A packet with no
       qualifying event counts in none

Alerts
------

Alert, drop and drop-flow scan verdicts produce an alert record of two
64-byte ring entries in host memory. A pass verdict, and a packet that was
not scanned, produce none. The first entry holds the packet and its verdict,
and the second the recorded events.

.. list-table:: Alert record, first entry
   :header-rows: 1
   :widths: 12 12 76

   * - Bytes
     - Size
     - Field
   * - 0
     - 16
     - source address
   * - 16
     - 16
     - destination address
   * - 32
     - 2
     - source port
   * - 34
     - 2
     - destination port
   * - 36
     - 1
     - IP protocol
   * - 37
     - 1
     - [0] IPv6, [2:1] ingress port
   * - 38
     - 1
     - verdict action
   * - 39
     - 1
     - recorded events (0 to 16)
   * - 40
     - 8
     - ingress timestamp (ns)
   * - 48
     - 4
     - occurrences
   * - 52
     - 4
     - qualifying events
   * - 56
     - 2
     - deciding signature
   * - 58
     - 2
     - image generation
   * - 60
     - 4
     - TCP sequence number

The second entry holds the recorded events, four bytes each: signature ID in
bytes 0 and 1 and end offset in bytes 2 and 3. Unused events are zero.
Addresses are in network byte order, as in the packet (an IPv4 address is
the IPv4-mapped form, so bytes 10 and 11 are ``0xFF`` and bytes 12 to 15
hold the address). Ports and every other field are little-endian. The TCP
sequence number is zero for UDP.

Writing the ring
~~~~~~~~~~~~~~~~

``RING_PRODUCER`` and ``RING_CONSUMER`` are entry indices from 0 to
``RING_SIZE - 1`` and wrap. Entry ``i`` is at ``RING_BASE + 64 i``. The
block writes each entry as one INCR burst of four 128-bit beats with AXI ID
1 (table loads read with ID 0), so bursts never cross a 4 KB boundary. It
moves ``RING_PRODUCER`` by two once the write responses of both entries are
in, so every record below the producer index is complete in host memory
when software reads the index. Records are published in the order of their
verdicts. A write answered with ``SLVERR`` or ``DECERR`` is counted in
counter 55, and its record is still published.

A record needs two free entries when its writing starts. The free entries
are ``(RING_CONSUMER - P - 1) mod RING_SIZE``, where ``P`` is the entry after
the last record the block has started to write, so records still waiting for
their responses take room too. A record that finds fewer than two is dropped,
counted in counter 32 and sets ``IRQ_STATUS[3]``. A ring of ``N`` entries
therefore holds at most ``N / 2 - 1`` records. For example, with
``RING_SIZE`` 8 and ``RING_CONSUMER`` 0, records go to entries 0, 2 and 4,
and a fourth is dropped until software moves the consumer index. A
``RING_CONSUMER`` write is used for records that start writing from the
second cycle after the write is accepted.

Verdicts never wait for the host. Records wait in a queue of 64 records,
and one more is held while it is written. A record that finds the queue
full is dropped, counted in counter 54 and sets ``IRQ_STATUS[3]``. The host
master writes at most one record every eight cycles and keeps up to 40
records in flight, so that rate holds while write responses return within
320 cycles. A long run of alert verdicts faster than that, or a host that is
slow to take writes or to answer them, fills the queue. For example, 81 alert verdicts on consecutive cycles while the host
holds ``awready`` low keep 65 records and count 16 in counter 54.

Interrupt coalescing
~~~~~~~~~~~~~~~~~~~~

A published record is unsignalled until ``IRQ_STATUS[2]`` is next set. The
bit is set when the unsignalled records reach ``COALESCE_COUNT``, or when
``COALESCE_TIME`` ns have passed on ``time_ns`` since the first of them was
published, whichever comes first. Every record published up to the cycle in
which the bit is set counts as signalled. By the count, the bit is set
within three cycles of the producer index move that reaches it. By time,
the deadline is ``COALESCE_TIME`` after the value of ``time_ns`` within one
cycle of the first record's producer index move, and the bit is set at most
five cycles after ``time_ns`` passes the deadline. A value of 0 turns either
rule off, and with both off the bit is never set. A new ``COALESCE_TIME``
applies from the next record that finds no unsignalled record. With the
reset values, every record sets the bit.

Changing the ring
~~~~~~~~~~~~~~~~~

Software writes ``RING_SIZE`` 0 before it changes ``RING_BASE`` or
``RING_SIZE``, and writes ``RING_CONSUMER`` 0 before the new size. While
``RING_SIZE`` is 0, ``RING_PRODUCER`` reads 0, every alert is dropped and
counted in counter 32, and records whose writing had started are never
published. They are counted in counter 32 too, and their writes still reach
the old ring's memory, so that memory must stay valid until the responses
are in. A new ring starts at entry 0. Changing ``RING_BASE`` or
``RING_SIZE`` while ``RING_SIZE`` is not 0 gives undefined ring contents.

A reset empties the record queue and sets ``RING_PRODUCER`` to 0, and
records in flight are lost. A write response that arrives with no record in
flight is taken and ignored. A response from before the reset would be
taken for a new record's, so the host side must be reset with the block
(see `Reset`_).

Reset
-----

``rst_n`` resets the whole block. While it is low and for the two cycles the
synchronizer needs after it rises, every ``ready`` and ``valid`` output is
low and no transfer is accepted. Egress ``tlast`` is low whenever
``tvalid`` is low, in reset and after it. After reset the registers hold their reset
values, counters are zero, no image is valid, the packet buffer is empty and
the tables below are cleared side by side. Ingress ``tready`` and
``STATUS.ready`` stay low until every clear has ended. The flow index's
clear decides in the full-size build, and in the ``make pnr`` build both
rise 8,194 cycles after ``rst_n`` rises (``make test``,
``top_flow_reset_mid``).

.. list-table:: Clears after reset
   :header-rows: 1
   :widths: 50 25 25

   * - Table
     - Full size (cycles)
     - ``make pnr`` (cycles)
   * - flow index, one row a cycle
     - 131,072
     - 1,024
   * - flow cache's tag rows, one set a cycle
     - 1,024
     - 256
   * - release scheduler's tables, one entry per buffer cell
     - 8,192
     - 8,192
   * - dispatcher's order tables, one entry per buffer cell
     - 8,192
     - 8,192

Packets in the block are lost, and the MAC source and sink models must
expect that. Nothing is assumed about DRAM contents at start. A transfer
offered in the first cycle after reset is accepted as soon as its ``ready``
rises.

The DRAM and host sides must be reset with the block, or have answered
every read and write, before ingress opens or a load or new records start.
AXI4 gives an interface one reset, and the block keeps no state of requests
from before its reset. A read answered after a reset of the block alone is
taken as the answer to a new request (a flow record read as the fill of a
miss that no longer exists), and a write burst cut by the reset would be
completed by the next write's beats.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Two packets of one flow
     - scanned one at a time, in arrival order, and released in arrival
       order
   * - Packets of different flows
     - order free
   * - Frames of classes other than TCP and UDP
     - each is its own flow, order free. Only TCP and UDP packets reach the
       flow tracker
   * - ``TABLE_CTRL.start`` while a load runs
     - ignored
   * - ``TABLE_ADDR`` or ``TABLE_LEN`` written while a load runs
     - the register takes the value, the running load keeps the values it
       started with
   * - Load completes while packets are in scan
     - they finish under their stamped epoch, later packets take the new one
   * - Second load while packets still use the idle epoch
     - the load waits for them before it writes a word
   * - Counter increment and counter read in one cycle
     - the read returns the value before the increment
   * - Counter increment and ``COUNTER_CLEAR`` in one cycle
     - the counter ends at the increment
   * - AXI4-Lite read and write in one cycle
     - the write is served first
   * - ``CLASS_ACTION`` or ``CONTROL`` written while packets are in flight
     - a packet takes the value in force when its descriptor is issued
   * - ``RING_CONSUMER`` written while a record is written
     - the record is dropped only if the value before the write left no room

Error responses
---------------

The block never retries a bus transfer. A transfer answered with an error
is handled as below. The flow tracker takes every response other than
``OKAY`` as an error.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Transfer
     - Outcome
   * - Table image read (host)
     - the image is rejected with ``TABLE_STATUS.result`` 6 and the
       load-error interrupt, and the active epoch stays in use
   * - Alert record write (host)
     - counted in counter 55, and the record is still published
   * - Flow record read (DRAM)
     - counted in counter 56. The record is not trusted: the packet that
       missed on it starts its flow as new, with no carry, no drop-flow flag
       and no dropped range, and the packets that joined that miss follow
       it
   * - Flow record write-back (DRAM)
     - counted in counter 57. The cache has already let the entry go, so the
       record is marked stale, and a later miss on it starts the flow as new,
       as after a read error, and is counted in counter 61

Build configurations
--------------------

The ``make pnr`` build (``MGD_CFG_PNR``) has 2 slices and tables for 1,024
signatures. Every table width is a package parameter.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Parameter
     - Full size
     - ``make pnr``
   * - Engine slices
     - 10
     - 2
   * - Signature ID width ``S``
     - 13
     - 10
   * - State width ``T`` (chain states)
     - 18 (262,144)
     - 15 (32,768)
   * - Chunk detector address width ``C``
     - 15
     - 12
   * - Short 2, short 3 address widths
     - 13, 13
     - 10, 10
   * - Pair detector address width, pair keys
     - 16, 40,960
     - 13, 5,120
   * - Range memory address width, ranges per key
     - 15, 16
     - 12, 16
   * - Output detector address width
     - 16
     - 13
   * - Suffix 1, 2, 3 address widths
     - 14, 13, 13
     - 11, 10, 10
   * - State list, suffix 1, 2, 3 list address widths
     - 15, 14, 13, 13
     - 12, 11, 10, 10
   * - List entries in all
     - 65,536
     - 8,192
   * - State list, suffix list sizes
     - 8, 4
     - 8, 4
   * - Events per lane and cycle
     - 23
     - 23
