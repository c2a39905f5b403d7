Skive-IPsec interface specification
===================================

Skive-IPsec is an inline IPsec ESP engine (RFC 4303) for one direction of a
100 Gb/s port. The egress build, ``sk_egress_top``, takes IP packets tagged
with an SA index and emits ESP packets in tunnel or transport mode, with
optional UDP encapsulation (RFC 3948). The ingress build, ``sk_ingress_top``,
does the reverse. Both use AES-GCM-128 or AES-GCM-256 as in RFC 4106. SA
contexts live in host memory and are cached on chip. This document gives
what you see at the ports, in host memory and in the registers. It is the
reference for the transaction-level model and for every test.

SAs can also use AES-CBC with HMAC-SHA-256-128, which runs on a slower path
of its own (see "AES-CBC with HMAC-SHA-256-128").

Clock and reset
---------------

Both builds have one clock, ``clk``, at up to 450 MHz, and one active-low
asynchronous reset, ``rst_n``. The reset is synchronized inside the block and
releases two clock edges after ``rst_n`` rises.

While the internal reset is asserted, every input handshake is ignored and
every ready and valid driven by the block is low: ``s_axis_pkt_tready``, ``m_axis_pkt_tvalid``,
``m_axis_rec_tvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``,
``m_axi_arvalid``, ``m_axi_bready``, ``m_axi_rready``, ``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid`` and
``s_axil_rvalid``.

A reset clears the installed map and the fault state of every SA, every
cached line, every queue and every register to its reset value. Packets inside the block are lost without a
record. After reset the AXI4-Lite port accepts accesses at once.
``s_axis_pkt`` starts a packet only when ``STATUS.READY`` is 1 and
``CTRL.ENABLE`` is 1, and a packet already started is taken to its last
beat. ``STATUS.READY`` rises at most 4,200 cycles after the
internal reset releases.

The block can be reset while host memory stays up. ``m_axi`` must then be
connected through an AXI isolation bridge that is not reset with the block.
When ``rst_n`` falls, the bridge completes every write burst that the block
had started, with ``WSTRB`` zero on the missing beats, and discards every B
and R response to a request issued before the reset. The testbench's memory
model includes this bridge and keeps running across block resets.

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Use
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_axis_pkt_tvalid``, ``_tready``, ``_tlast``
     - in, out, in
     - 1
     - packet input
   * - ``s_axis_pkt_tdata``
     - in
     - 256
     - packet bytes, byte ``k`` in ``[8k+7:8k]``
   * - ``s_axis_pkt_tkeep``
     - in
     - 32
     - byte enables
   * - ``s_axis_pkt_tuser``
     - in
     - 12 (egress), 8 (ingress)
     - egress SA index, ingress local-address index
   * - ``m_axis_pkt_tvalid``, ``_tready``, ``_tlast``
     - out, in, out
     - 1
     - packet output
   * - ``m_axis_pkt_tdata``, ``_tkeep``
     - out
     - 256, 32
     - packet bytes
   * - ``m_axis_pkt_tuser``
     - out
     - 32
     - status, SA index and ordinal (below)
   * - ``m_axis_rec_tvalid``, ``_tready``, ``_tlast``
     - out, in, out
     - 1
     - drop and exception records, ``tlast`` always 1
   * - ``m_axis_rec_tdata``
     - out
     - 64
     - record word
   * - ``m_axi_aw*``
     - out
     - id 4, addr 64, len 8, size 3, burst 2
     - write address, with ``awvalid`` and ``awready``
   * - ``m_axi_w*``
     - out
     - data 256, strb 32, last 1
     - write data, with ``wvalid`` and ``wready``
   * - ``m_axi_b*``
     - in
     - id 4, resp 2
     - write response, with ``bvalid`` and ``bready``
   * - ``m_axi_ar*``
     - out
     - id 4, addr 64, len 8, size 3, burst 2
     - read address, with ``arvalid`` and ``arready``
   * - ``m_axi_r*``
     - in
     - id 4, data 256, resp 2, last 1
     - read data, with ``rvalid`` and ``rready``
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``,
       ``s_axil_r*``
     - in, out
     - addr 16, data 32, strb 4, resp 2
     - AXI4-Lite registers, without prot signals
   * - ``irq``
     - out
     - 1
     - level interrupt, registered

Packet streams
--------------

A packet on ``s_axis_pkt`` starts at its IP header in byte 0 of the first
beat. ``tkeep`` must be all ones on every beat but the last, and contiguous
from byte 0 and not zero on the last. Packets up to 9,216 bytes are accepted. Longer
packets are read in full and dropped as oversize. The block numbers input
packets with a 16-bit ordinal that starts at 0 after reset and wraps.

Every input packet leaves as exactly one of these dispositions:

- a delivery on ``m_axis_pkt`` with status processed;
- a delivery on ``m_axis_pkt`` with status bypass (ingress only), the packet
  unchanged;
- an exception: the packet unchanged on ``m_axis_pkt`` with status exception,
  and one exception record on ``m_axis_rec``;
- a drop: one drop record on ``m_axis_rec`` and nothing on ``m_axis_pkt``.

Output packets follow the input rules for ``tkeep``. ``m_axis_pkt_tuser`` is
constant over a packet.

.. list-table::
   :header-rows: 1

   * - ``m_axis_pkt_tuser`` bits
     - Field
   * - 15:0
     - input ordinal
   * - 27:16
     - SA index (egress: the input ``tuser``; ingress: the SA found, 0 for
       bypass and exceptions)
   * - 29:28
     - status: 1 processed, 2 bypass, 3 exception
   * - 31:30
     - zero

Ordering
~~~~~~~~

Packets of one SA leave in input order, and so do their records. The order
between ``m_axis_pkt`` and ``m_axis_rec`` is free, so a record can leave
before a packet that arrived earlier. Packets of
different SAs may leave in any order, because a packet whose SA misses in the
cache waits while others pass. Exceptions and drops found by the parser
(reasons 0x01 to 0x05) are not ordered with the packets of their SA index,
and the records of an ingress CBC SA are ordered as "CBC ordering" states.
Use the ordinal to match outputs with inputs.

Records
~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``m_axis_rec_tdata`` bits
     - Field
   * - 63:60
     - type: 1 drop, 2 exception
   * - 59:52
     - reason
   * - 51:40
     - SA index, as in ``m_axis_pkt_tuser``
   * - 39:24
     - input ordinal
   * - 23:10
     - input length in bytes (9,216 for oversize packets)
   * - 9:0
     - zero

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
     - Build
     - Type
   * - 0x01
     - malformed: IP version not 4 or 6, IPv4 IHL below 5, length field not
       equal to the received length, packet shorter than its fixed header,
       ``tkeep`` not as required
     - both
     - drop
   * - 0x02
     - oversize: more than 9,216 bytes
     - both
     - drop
   * - 0x03
     - IPv4 fragment (MF set or offset not zero)
     - both
     - exception
   * - 0x04
     - IPv4 options (IHL above 5)
     - both
     - exception
   * - 0x05
     - IPv6 extension header (next header 0, 43, 44, 51, 60, 135, 139, 140,
       253 or 254)
     - both
     - exception
   * - 0x06
     - no SA for the SPI and local-address index
     - ingress
     - drop
   * - 0x07
     - context not valid, or its direction is not this build's
     - both
     - drop
   * - 0x08
     - SA not installed, and not faulted since its last install
     - both
     - drop
   * - 0x09
     - SA faulted since its last install, whether or not it is still
       installed (this takes precedence over 0x08)
     - both
     - drop
   * - 0x0A
     - sequence number overflow
     - egress
     - drop
   * - 0x0B
     - hard lifetime reached
     - both
     - drop
   * - 0x0C
     - replay
     - ingress
     - drop
   * - 0x0D
     - below the window
     - ingress
     - drop
   * - 0x0E
     - ICV failure
     - ingress
     - drop
   * - 0x0F
     - pad bytes or pad length wrong
     - ingress
     - drop
   * - 0x10
     - next header wrong for the mode
     - ingress
     - drop
   * - 0x11
     - inner length inconsistent
     - ingress
     - drop
   * - 0x12
     - dummy packet (next header 59), committed
     - ingress
     - drop
   * - 0x13
     - reserved, never produced
     - none
     - drop
   * - 0x14
     - outer ECN CE on an inner packet that is not ECN-capable
     - ingress
     - drop

Checks apply in this order: oversize, malformed, fragment, IPv4 options,
IPv6 extension header, then the SA checks (not installed or faulted, context
not valid, the ingress CBC ciphertext length, hard lifetime, sequence
overflow). A packet gets the first
reason that applies. An IPv4 header with IHL above 5 is an options exception
even when IHL times 4 exceeds the packet. The length in a record is the
number of bytes received, 32 for every beat before the last plus the bytes
enabled by ``tkeep`` on the last.

SA contexts in host memory
--------------------------

Context ``i`` (0 to 4,095) is 512 bytes at ``CTX_BASE + 512 * i``.
``CTX_BASE`` must be a multiple of 512. Integers are little-endian. The
salt, keys and template are byte strings in wire order.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Field
   * - 0x000
     - 4
     - flags (below)
   * - 0x004
     - 4
     - SPI as an integer, sent big-endian on the wire
   * - 0x008
     - 4
     - GCM salt, the first four nonce bytes
   * - 0x00C
     - 2
     - ingress: RFC 3948 transport checksum adjustment (one's complement
       sum of the original addresses minus the received ones); egress: zero
   * - 0x00E
     - 2
     - zero
   * - 0x010
     - 8
     - soft byte limit, 0 for none
   * - 0x018
     - 8
     - hard byte limit, 0 for none
   * - 0x020
     - 8
     - soft packet limit, 0 for none
   * - 0x028
     - 8
     - hard packet limit, 0 for none
   * - 0x030
     - 16
     - zero
   * - 0x040
     - 32
     - cipher key (AES-128 uses the first 16 bytes)
   * - 0x060
     - 32
     - HMAC key (CBC SAs)
   * - 0x080
     - 64
     - outer header template (below)
   * - 0x0C0
     - 8
     - SEQ: egress, the last sequence number sent (0 before the first);
       ingress, the window top
   * - 0x0C8
     - 8
     - LEASE: egress, the highest number the cache may send
   * - 0x0D0
     - 8
     - BYTES: bytes counted for lifetimes
   * - 0x0D8
     - 8
     - PKTS: packets counted for lifetimes
   * - 0x0E0
     - 4
     - STATE (below)
   * - 0x0E4
     - 28
     - zero
   * - 0x100
     - 128
     - ingress window, bit ``j`` for number ``top - j``, bit 0 of byte
       0x100 is the top
   * - 0x180
     - 128
     - zero

.. list-table::
   :header-rows: 1

   * - Flag bit
     - Name
     - Meaning when set
   * - 0
     - VALID
     - context may be cached
   * - 1
     - INGRESS
     - ingress SA (egress SAs have it clear)
   * - 2
     - CBC
     - AES-CBC with HMAC-SHA-256-128, else AES-GCM
   * - 3
     - KEY256
     - 256-bit AES key, else 128-bit
   * - 4
     - TUNNEL
     - tunnel mode, else transport mode
   * - 5
     - OUTER_V6
     - tunnel outer header is IPv6
   * - 6
     - UDP
     - UDP encapsulation (RFC 3948)
   * - 7
     - ESN
     - 64-bit extended sequence numbers
   * - 8
     - DSCP_SET
     - outer DSCP from the template, else copied from the inner header

.. list-table::
   :header-rows: 1

   * - STATE bit
     - Name
     - Meaning when set
   * - 0
     - CHECKED_OUT
     - a cache may hold the SA, and SEQ may be stale
   * - 1
     - SOFT_EXPIRED
     - the soft lifetime event was raised
   * - 2
     - HARD_EXPIRED
     - the hard lifetime or overflow event was raised

Template
~~~~~~~~

Template bytes 0 to 39 hold the tunnel-mode outer IP header image, bytes 40
and 41 the UDP source port and bytes 42 and 43 the UDP destination port, in
network order. Other bytes are zero.

For an IPv4 outer header the block copies bytes 0 to 19 and then writes the
total length, the identification, the protocol and the checksum. Version and
IHL must be 0x45. Flags and fragment offset (DF only), TTL and addresses are
taken from the template. For an IPv6 outer header the block copies bytes 0
to 39 and writes the payload length and the next header. Version, flow
label, hop limit and addresses are taken from the template. In both, the
DSCP is the template's when DSCP_SET is 1 and the inner packet's otherwise,
and the ECN field is copied from the inner packet (RFC 4301 section 5.1.2,
RFC 6040 normal mode). The template is not used in transport mode, except
for the UDP ports.

Egress processing
-----------------

An egress packet is processed with the SA named by its ``tuser``.

ESP packet
~~~~~~~~~~

The payload ``P`` is the whole input packet in tunnel mode, and the bytes
after the IP header in transport mode. The trailer appends pad bytes 1, 2,
3 and so on up to the pad length, then the pad length byte, then the next
header. The pad length is the smallest from 0 to 3 that makes ``len(P) + pad
+ 2`` a multiple of 4. The next header is 4 for an IPv4 inner packet and 41
for IPv6 in tunnel mode, and the input protocol or next header in transport
mode.

The output packet is, in order:

1. the outer IP header: in tunnel mode built from the template as above, in
   transport mode the input IP header with its protocol or next header set to
   50 (17 with UDP), its length fields updated and, for IPv4, its checksum
   recomputed; TTL, identification, TOS and flow label are kept;
2. with UDP, an 8-byte UDP header: ports from the template, length from the
   UDP header to the end, checksum 0 over IPv4 and the RFC 8200 section 8.1
   checksum over IPv6;
3. the ESP header: SPI and the low 32 bits of the sequence number;
4. the IV: the 64-bit sequence number, big-endian;
5. the ciphertext of ``P``, pad, pad length and next header;
6. the 16-byte ICV.

In tunnel mode with an IPv4 outer header the identification is a 16-bit
counter that is 0 after reset and increments after every such packet that is
sent. Of the template's flags and fragment offset only DF is kept.

GCM
~~~

The key is the context's cipher key. The nonce is the salt followed by the
IV. The AAD is the SPI and the low 32 bits of the sequence number, or with
ESN the SPI, the high 32 bits and the low 32 bits (RFC 4106 section 5). The
ICV is the full 16-byte GCM tag.

Sequence numbers and the lease
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Numbers of one SA start at ``S + 1`` and increase by one per processed
packet in input order. ``S`` is SEQ when CHECKED_OUT is clear, and LEASE when
it is set. No number is sent twice for one SA, across evictions, faults and
resets.

When the SA is fetched into the cache, the block writes SEQ = ``S``, LEASE =
``S + 65,536``, CHECKED_OUT = 1 and the current BYTES, PKTS and expiry flags,
and waits for the write response before the SA's first packet is processed.
Every later write of the mutable part (renewal, eviction) also carries the
current counts and flags. The cache never
sends a number above the LEASE held in host memory. When fewer than 32,768
numbers remain below the lease, the block writes LEASE + 65,536 ahead of
need. LEASE is a 64-bit number with or without ESN and saturates at 2^64 - 1. A packet whose number would
pass the lease waits. An egress line is written
back on every eviction, even when no packet used it, because host memory
holds CHECKED_OUT set from the lease write onwards.

When the line leaves the cache (eviction, invalidate, uninstall) the block
writes the exact SEQ, the current counts and CHECKED_OUT = 0. After a reset,
a fault or a lost write the next fetch starts at the lease.

Without ESN the largest number is 2^32 - 1, with ESN 2^64 - 1. A packet that
would need a larger number is dropped with reason 0x0A, and the first such
drop raises a hard-expiry event (info 1) and sets HARD_EXPIRED.

Lifetimes
~~~~~~~~~

BYTES counts the input length of every processed packet, and PKTS counts the
packets. Before a packet is processed, if a hard limit is non-zero and its
count has reached it, the packet is dropped with reason 0x0B. The first such
drop raises a hard-expiry event (info 0) and sets HARD_EXPIRED. An SA raises
at most one hard-expiry event, whichever cause comes first. After a
packet is counted, if a soft limit is non-zero and its count has reached it
and SOFT_EXPIRED is clear, a soft-expiry event is raised and SOFT_EXPIRED is
set. Each event is raised at most once per SA while the flags persist in the
context.

SA cache
--------

The block caches 256 SA contexts in 64 sets of 4 ways. The set of SA ``i`` is
``i mod 64``. A packet whose SA misses waits for its context to be fetched
while packets of other SAs pass.

A way is in use while it is being fetched or refetched, or replays parked
packets. It is also in use while it holds packets that are past lookup:

* a packet dropped at dispatch holds it until the drop is dispatched, in
  either build;
* a processed egress GCM packet holds it until its job leaves the SA cache,
  because the job carries the key, template and sequence number;
* a processed egress CBC packet holds it until the packet has left
  ``m_axis_pkt``;
* a processed ingress packet holds it until its commit or release has been
  written to the line's state.

A packet that misses
in a set whose four ways are all in use waits in a wait queue of 8 packets,
and packets behind it go on. It is looked up again when a way of its set is
free or its SA has been fetched meanwhile, and it sees the installed state
of its SA at that lookup. A later packet of the same SA waits behind it, and
so does a later packet of any SA that misses in the same set. Waiting
packets are looked up again oldest first, and those of one SA in input
order. While the wait queue is full, the block looks up no further packet
until a waiting packet leaves it, and the input backs up as for any other
stall.

A context is read with one burst of 8 beats
(egress) or 12 beats (ingress) from its base address. The mutable part is
written with one burst of 2 beats from offset 0x0C0 (egress) or 6 beats
(ingress). All writes use AWID 0. A read uses ARID 0 to 7. Read data of
different IDs may interleave.

A fetch whose R response carries SLVERR or DECERR, and a write whose B
response carries an error, fault the SA: its installed bit is cleared, the
line is discarded without a write-back, one SA-fault event is raised, and its
packets drop with reason 0x09 until it is installed again. A fetched context
with VALID clear, or with a direction that is not the build's, is not cached,
and the packets waiting for it drop with reason 0x07.

Once an SA has faulted, whatever the cause (a failed fetch, a failed write of
any kind, an uncorrectable word on a dirty line, or one found in the state
read for a write-back), the block issues no write of it until it is
installed again. After a B response with an error, AWVALID is raised for no
write of that SA in a later cycle. A write of the SA whose address is already
out (AWVALID high or taken) when that response arrives is completed. A write
of the SA that is still queued inside the block is discarded. A flush,
uninstall or invalidate whose own write-back is discarded completes with
status 0x04. One that finds the line faulted frees it without a write-back
(uninstall and invalidate, status 0x00) or writes nothing (flush, status
0x04). Packets of the SA that have passed lookup but not dispatch drop with
reason 0x09. The next fetch after the install starts at the LEASE in host
memory. BREADY is high from the second clock edge after the internal reset
releases, except for one to three cycles each time a discarded write leaves
the write queue.

The key and hash-key material is never readable through any port.

Context errors
~~~~~~~~~~~~~~

Every 64-bit word of a cached context carries a (72,64) SECDED code. A packet
reads the key, hash-key, parameter, template and sequence state words of its
line at dispatch, and in ingress also the window. An ingress commit reads the
state and the window again. A single-bit error is corrected, and the
corrected word is used and written back to the cache. ``ECC_CORRECTED``
counts one for a dispatch read of the context words that corrects any word,
and one for each read of the state and window that does. An uncorrectable
word counts one in ``ECC_UNCORRECTABLE`` for the packet, commit or eviction
whose read found it, however many of its words are bad.

What an uncorrectable word does depends on whether the line is dirty. A line
is clean when it is fetched. It becomes dirty when its mutable state first
changes, and stays dirty until it leaves the cache:

.. list-table::
   :header-rows: 1

   * - Build
     - The line becomes dirty when
   * - egress
     - a packet of the line is processed, or dropped with reason 0x0A or 0x0B
   * - ingress
     - a commit of the line is accepted, or a packet is dropped at dispatch
       with reason 0x0B

A flush does not make a line clean.

An uncorrectable word on a clean line starts a refetch. The packet that
found it is parked again, and so is every later packet of the SA that has
passed lookup but not yet dispatch. Packets of the SA that arrive during the
refetch park behind them. The line is fetched again in place, with one read
like any fetch, and no victim is chosen. A refetch writes nothing to host
memory: there is no lease write, and in ingress no CHECKED_OUT check or
write. It takes SEQ from host memory as exact, so egress numbers continue at
SEQ + 1 with none skipped. The parked packets are then dispatched in input
order. Packets dispatched before the error keep the context they read, so
no packet is lost, repeated or reordered. No event is raised.

The SA's traffic resumes within the fill latency plus 64 cycles. This is
measured from the dispatch of the packet that found the error to the
dispatch of the first packet replayed after the refetch, and the fill
latency is that of an ordinary fetch of the SA, from its read address to the
dispatch of its first packet.

In ingress, commits of the SA's packets that are in flight when the refetch
starts wait until the refetched state is in place, and are then made on it,
so the window never loses an accepted number. A commit whose own read of the
state or window is uncorrectable starts the same refetch when the line is
clean, and is made after it.

An uncorrectable word on a dirty line faults the SA as a failed fetch does:
its installed bit is cleared, one SA-fault event is raised, the line is
discarded without a write-back, and its packets drop with reason 0x09 until
it is installed again. This includes the later packets of the SA that had
already passed lookup. In ingress, commits waiting on the line are refused
with reason 0x09.

A refetch ends in a fault, with one SA-fault event and reason 0x09 for the
parked packets, when:

- its read returns SLVERR or DECERR;
- a commit of the line that was in flight when the refetch started is
  accepted before the read returns, which makes the line dirty;
- a packet replayed after the refetch, or a commit of the line, finds
  another uncorrectable word after the refetch read has returned and before
  every re-parked packet has been dispatched.

A refetch that reads a context with VALID clear, or with the other
direction, drops the parked packets with reason 0x07 as a fetch does. When
a refetch fails while packets dispatched before its error are still in
flight, later packets of the SA drop with reason 0x09 until those packets
have their dispositions.

Every clean line with an uncorrectable word is refetched. A refetch holds a
fill slot only for its read, so at most eight read at once, and a refetch
that finds every fill slot busy waits for one with its packets parked. The resume
bound then applies from the cycle its read takes a fill slot. Up to 13
refetches can be in progress. While more than eight are, packets that read
a context are dispatched one at a time, and while more than eleven are, they
wait until a refetch ends, so that every uncorrectable word on a clean line
finds room for its refetch. Packets of every SA can be delayed then.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - two packets of one SA
     - processed and sent in input order, with increasing numbers
   * - packets of different SAs
     - order free
   * - a packet and a command on its SA
     - the packet sees the installed state at its lookup; which of the two
       goes first when they arrive together is free
   * - a packet and a command on another SA
     - the packet is not held by the command
   * - an install or invalidate and packets of its SA that is cached
     - packets looked up before the command use the cached copy; packets
       looked up after it park and use the context fetched after it
   * - a flush and packets of its SA
     - the flush writes the state after every packet dispatched before it;
       later packets are not held
   * - an uninstall and packets of its SA
     - packets looked up before it are processed, later ones drop with
       reason 0x08, all in input order
   * - an install or invalidate and a fetch, replay or lease write of its SA
     - the command waits for it to finish before it discards or writes back
       the line
   * - an install and a fault of its SA while the install waits
     - the SA stays faulted and the packets parked on the line drop with
       reason 0x09
   * - a fetch and a write of one SA
     - the read is issued only after the B response of every earlier write
       of that SA, including an eviction write-back decided in the same
       lookup
   * - a lease write and an eviction of one SA
     - both are written, in the order issued, on AWID 0; the eviction comes
       last and leaves the exact number with CHECKED_OUT clear
   * - a flush and a lease write of one SA
     - the flush waits for the lease write's B response, and every state
       write carries the data sampled in issue order, so host memory never
       goes back to an older lease
   * - two commands
     - executed one at a time in queue order
   * - an install of an SA that is installed and cached
     - the cached copy is dropped without a write-back, so the next fetch
       starts at LEASE; if the line had been evicted before, it starts at
       SEQ. Either start is safe, and which one applies is free
   * - an uncorrectable word on a clean line and packets of its SA
     - every packet is processed once, in input order, with the numbers it
       would have had without the error
   * - an uncorrectable word on a clean line and a commit of its SA in flight
     - the commit waits for the refetch and is made on the refetched state
   * - uncorrectable words on clean lines of several SAs
     - every line is refetched and no SA faults; the order between their SAs
       is free
   * - an uncorrectable word and an eviction choosing a victim in its set
     - the refetching line is never a victim
   * - a command on an SA whose line is refetching
     - the command waits until the refetch and its replay are over, as it
       does for a fetch

Ingress processing
------------------

The ingress build takes IP packets from the network, with the 8-bit local
address index (LAI) of the receiving address in ``s_axis_pkt_tuser``, and
delivers the inner packets of ESP packets that authenticate and pass the
anti-replay window. Other traffic passes through unchanged.

Classification
~~~~~~~~~~~~~~

The checks for oversize, malformed, fragment, IPv4 options and IPv6
extension headers apply to every ingress packet as they do in egress, in the
same order. A packet that passes them is classified by its IP protocol or
next header:

- protocol 50 is ESP, and the ESP header follows the IP header;
- protocol 17 with UDP destination port ``UDP_PORT`` and a UDP payload whose
  first four bytes are not all zero is UDP-encapsulated ESP (RFC 3948), and
  the ESP header follows the UDP header;
- every other packet is bypass, including UDP packets to ``UDP_PORT`` whose
  payload is shorter than four bytes or starts with four zero bytes (IKE
  with the non-ESP marker, NAT keepalives).

A bypass packet leaves unchanged on ``m_axis_pkt`` with status bypass and SA
index 0. Bypass packets leave in input order among themselves, and a CBC
packet in the pool can be passed by them, as "CBC ordering" states.

An ESP packet is malformed (reason 0x01) when its UDP length field, if it
has one, differs from the IP payload length, or when its ciphertext length
is below 4 or not a multiple of 4. The ciphertext length is the input length
less the outer IP header, the UDP header if present, the 8-byte ESP header,
the 8-byte IV and the 16-byte ICV.

SA lookup
~~~~~~~~~

The SA of an ESP packet is found in the SA table by the key (SPI, LAI). The
table has 1,024 sets of 4 ways. The set of a key is

``set = SPI[9:0] ^ SPI[19:10] ^ SPI[29:20] ^ {SPI[31:30], LAI[7:0]}``

where ``SPI[k]`` is bit ``k`` of the SPI read as a big-endian integer. A key
with no entry drops the packet with reason 0x06. A reset clears every entry.

Entries are added and removed by commands (see "Commands and events"). An
insert takes the first free way of the key's set, in way order 0 to 3. The
table is read once per packet. A packet whose lookup reads the set before a
command writes it sees the old contents, and one that reads it after sees
the new. The command's done event is raised after the write, so every packet
that enters ``s_axis_pkt`` after you have read that event sees the change.
For packets already inside the block, which of the two goes first is free.
Lookups are never held by commands.

SA checks and sequence numbers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The SA found is checked as in egress (not installed or faulted, context not
valid or not an ingress context, cipher, hard lifetime), with the same
reasons. Then its sequence number is inferred and checked against the
window.

The window holds ``W`` = 1,024 numbers. Its top ``T`` is SEQ in the context,
the highest number accepted so far (0 before the first), and bit ``j`` of
the window stands for number ``T - j``. Without ESN the number ``N`` is the
32-bit sequence number of the ESP header. With ESN, the low half ``s`` comes
from the header and the high half is inferred from ``T = Th * 2^32 + Tl``
as in RFC 4303 Appendix A:

- if ``Tl >= W - 1``: the high half is ``Th + 1`` when ``s < Tl - W + 1``,
  else ``Th``;
- if ``Tl < W - 1``: the high half is ``Th - 1`` when ``s >= Tl - W + 1``
  (computed modulo 2^32), else ``Th``.

A number of 0, a high half below 0 and a number more than ``W - 1`` below
``T`` are below the window (reason 0x0D). A high half of 2^32 is taken as
below the window too. A number at or below ``T`` whose bit is set is a replay
(reason 0x0C). These checks are made before any decryption, on the window as
it is when the packet is dispatched.

The window changes only when a packet commits, which happens after its ICV
and trailer checks have passed. The commit checks the number again against
the current window. A replay found there drops the packet with reason 0x0C.
Otherwise, when ``N > T`` the window moves up by ``N - T`` (the new bits are
clear) and SEQ becomes ``N``, and the bit of ``N`` is set. Of two packets
with the same number in flight, the first to commit is accepted and the
second is dropped as a replay. If the first fails its ICV or a trailer
check, the second can still be accepted. Failures of the ICV, the trailer
checks and the window leave the window and the counts unchanged.

The pre-check sees the window as the commits accepted before it left it,
and not the commits still in flight. Near the window edge a packet can
therefore be dropped as a replay (0x0C) at its commit where a later look
at the window would have given 0x0D, or where the ICV, checked against a
high half inferred from the older top, would have failed (0x0E).

BYTES counts the input length and PKTS the number of committed packets,
dummies included. The hard-lifetime check is made at dispatch as in egress,
and counts change at commit, so packets already in flight when a limit is
reached still commit and can take the counts past it. The soft-lifetime
event is raised at the commit that reaches the limit.

Decryption and checks
~~~~~~~~~~~~~~~~~~~~~

The GCM nonce is the salt followed by the 8-byte IV of the packet, which
need not equal the sequence number. The AAD is the SPI and the low half of
the number, or with ESN the SPI, the inferred high half and the low half
(RFC 4106 section 5). The ICV is compared with the computed tag over all 128
bits, in a time that does not depend on the data.

The decrypted text is the payload, the pad bytes, the pad length and the
next header. When the ICV matches, these checks are made in order:

.. list-table::
   :header-rows: 1

   * - Check
     - Failure reason
   * - pad length plus 2 is at most the text length, and the pad bytes are
       1, 2, 3 and so on up to the pad length
     - 0x0F
   * - next header: tunnel mode 4, 41 or 59; transport mode anything but 4
       and 41
     - 0x10
   * - tunnel mode: the payload holds at least a fixed IP header whose
       version matches the next header (4 for 4, 6 for 41), and its IPv4
       total length, or IPv6 payload length plus 40, equals the payload
       length
     - 0x11
   * - tunnel mode: the outer ECN is CE and the inner ECN is Not-ECT (RFC
       6040 section 4.2)
     - 0x14

Next header 59 is a dummy packet. It skips the inner-length and ECN checks,
is committed, and is then dropped with reason 0x12. A dummy whose commit
finds a replay is dropped with reason 0x0C.

Delivered packets
~~~~~~~~~~~~~~~~~

In tunnel mode the output is the inner packet, the payload without padding
and trailer. Its ECN field is combined with the outer one as in RFC 6040
normal mode: an outer CE sets CE, an outer ECT(1) turns an inner ECT(0) into
ECT(1), and any other combination leaves the inner field as it is. The inner
DSCP is kept. When an IPv4 inner ECN changes, its header checksum is
updated.

In transport mode the output is the outer IP header followed by the
payload. IPv4 gets protocol set to the next header, total length set to 20
plus the payload length and a recomputed checksum. IPv6 gets next header
set to the next header and payload length set to the payload length. Other
fields are kept. When the packet arrived UDP-encapsulated and either the
next header is 6 and the payload holds at least 18 bytes, or it is 17 with
at least 8 bytes and a non-zero UDP checksum, the checksum field ``C``
becomes ``C +' A``, where
``+'`` is 16-bit one's complement addition and ``A`` is the context's
checksum adjustment at offset 0x00C (RFC 3948 section 3.1.2).

A packet leaves only after its ICV, trailer checks and commit have
passed, so no part of a dropped packet appears on ``m_axis_pkt``. Its
``tuser`` carries status processed, the SA index and the ordinal.

Ingress contexts
~~~~~~~~~~~~~~~~

An ingress context has INGRESS set. SEQ holds the window top, and the window
is at 0x100. LEASE is unused, and the value the block writes there is not
specified. When an SA is fetched, and the fetch is
not a refetch of a cached line, the block reads 12 beats, then writes the
state (2 beats from 0x0C0) with CHECKED_OUT set and waits for the write
response before it dispatches the SA's first packet. A fetch that finds
CHECKED_OUT already set faults the SA: its window may be older than what was
accepted before a reset, so the SA stays refused until you write a new
context with CHECKED_OUT clear and install it. Eviction writes SEQ, the
counts, STATE with CHECKED_OUT clear and the window (6 beats from 0x0C0).

A packet keeps its SA's line in the cache from its lookup until its commit
has been written to the line's state, so an eviction write-back always
carries every committed number. An ECC scrub of the window is a
read-modify-write ordered with commits of the same line, so a scrub never
restores a bit that a commit cleared or clears one it set.

Commits are made one at a time, in the order in which the packets' ICV
and trailer checks finish, whatever their SAs. While the line of an SA is
refetched (see "Context errors"), its commits wait. A commit that was
already being made when the refetch started, but had not yet been
accepted or refused, is made again from the start on the refetched state.
When the refetched state is in place, the waiting commits are made on it
in their order, so each packet is checked against the window exactly once
and gets one disposition. Because the order is kept, a commit of another
SA that comes after a waiting commit waits with it, and the back editor
holds those packets meanwhile. Commits of other SAs that come before it
are not held.

When a commit reads an uncorrectable state or window word, it waits in
the same way, and the line is refetched if it is clean. If the SA faults
instead, because the line was dirty or the refetch failed, its waiting
commits are refused and their packets drop with reason 0x09. Every commit
of an SA that has faulted is refused with reason 0x09, dummies included,
and the window is left unchanged. A soft-limit word that cannot be read
at a commit does not stop the commit, and the soft-lifetime event is then
raised at the first commit after the next packet of the SA has been
dispatched.

Ingress where requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - two packets of one SA with the same number in flight
     - the first to commit is accepted, the second drops as a replay
   * - a commit and an eviction of the same SA
     - the line stays until the commit is written, and the write-back
       carries the committed bit
   * - a lookup and an SA table insert or delete of its key
     - the lookup sees the table as it was when it read the set
   * - two inserts of one key
     - executed in queue order; the second answers status 0x05
   * - a commit and a later packet of the same SA at dispatch
     - the packet's pre-check sees every commit accepted before it
   * - a refetch of an SA's line and commits of its packets
     - the commits wait, are then made once each in order on the
       refetched window, and a replay of any number committed before or
       after the refetch drops with reason 0x0C
   * - a refetch of one SA and commits of other SAs
     - a commit that comes after a waiting commit waits with it, and the
       others are not held
   * - a commit that reads an uncorrectable state or window word
     - the commit waits and is made once after the refetch of a clean
       line. On a dirty line the SA faults and the packet drops with
       reason 0x09
   * - a fault of an SA and commits of its packets not yet made
     - the commits are refused and the packets drop with reason 0x09
   * - a flush and commits of its SA
     - the write carries every commit of a packet dispatched before the
       flush. A commit of a later packet may or may not be in it

AES-CBC with HMAC-SHA-256-128
-----------------------------

An SA whose CBC flag is set encrypts with AES-CBC (RFC 3602) and
authenticates with HMAC-SHA-256-128 (RFC 4868) instead of AES-GCM. Its
packets pass through a pool of eight serial engines beside the GCM
datapath. The cipher key is taken from offset 0x040 as for GCM, and the
HMAC key is the 32 bytes at offset 0x060. The salt is not used. Everything
that this section does not change is the same as for a GCM SA: the
classification, the SA checks, sequence numbers and the lease, lifetimes,
the window, the trailer checks, delivered packets and commands.

CBC egress
~~~~~~~~~~

The trailer is built as for GCM, except that the pad length is the smallest
from 0 to 15 that makes ``len(P) + pad + 2`` a multiple of 16. The text
``T`` (payload, pad bytes, pad length and next header) is split into 16-byte
blocks ``T0`` to ``Tn-1``. The output packet has the layout given in "ESP
packet", with a 16-byte IV and a 16-byte ICV, and its IP and UDP lengths
count the longer IV.

The IV is ``E(K, B)``, where ``E`` is AES-128 or AES-256 as KEY256 selects,
``K`` is the cipher key and ``B`` is the 16-byte block made of the 64-bit
sequence number (bytes 0 to 7), the SPI (bytes 8 to 11) and four zero bytes,
both numbers big-endian (NIST SP 800-38A Appendix C). Without ESN the
number is below 2^32, so bytes 0 to 3 of ``B`` are zero. Because no number
is sent twice, an SA never repeats an IV.

The ciphertext is ``C0 = E(K, T0 xor IV)`` and ``Ci = E(K, Ti xor Ci-1)``.
The ICV is the first 16 bytes of HMAC-SHA-256 under the HMAC key over the
message below, which is the packet from the ESP header to the end of the
ciphertext followed, with ESN, by the high half of the number (RFC 4303
section 2.2.1).

.. list-table::
   :header-rows: 1

   * - Message bytes
     - Field
   * - 0 to 3
     - SPI, big-endian
   * - 4 to 7
     - low 32 bits of the sequence number, big-endian
   * - 8 to 23
     - IV
   * - 24 to 16n + 23
     - ciphertext ``C0`` to ``Cn-1``
   * - 16n + 24 to 16n + 27
     - with ESN only, high 32 bits of the sequence number, big-endian

CBC ingress
~~~~~~~~~~~

The parser's ESP framing checks apply to every ESP packet, because the
cipher is known only once the SA is found. For a CBC SA the ciphertext
length is the input length less the outer IP header, the UDP header if
present, the 8-byte ESP header, the 16-byte IV and the 16-byte ICV. In place
of the cipher check, a packet whose ciphertext length is below 16 or not a
multiple of 16 is dropped as malformed (reason 0x01), and its record
carries the SA index. The sequence number is then inferred and pre-checked
against the window as for GCM.

The block computes the ICV over the message of the table above, built from
the received ESP header, IV and ciphertext and, with ESN, the inferred high
half. It compares the result with the received ICV over all 128 bits, in a
time that does not depend on the data, and drops the packet with reason
0x0E when they differ. The text is ``Ti = D(K, Ci) xor Ci-1``, where ``D``
is the AES inverse cipher and ``C-1`` is the received IV. When the ICV
matches, the trailer checks, dummies, the commit and the delivered packet
follow the GCM rules. Any pad length from 0 to 255 is accepted if the pad
bytes are right.

CBC ordering
~~~~~~~~~~~~

Processed packets of one CBC SA leave in input order. A CBC packet takes
longer than a GCM packet of the same length, so packets of other SAs, GCM
or CBC, can pass it. Only packets that pass the SA checks and the window
pre-check enter the pool. The record of a packet dropped before the pool
can therefore leave before the records of earlier packets of its SA that
are still in the pool. In ingress the records of one CBC SA are in input
order among the drops made before the pool, and among the drops made after
it (ICV, trailer checks, dummies and replays found at the commit), but not
across the two groups. In egress every packet that enters the pool is
delivered, so the records of a CBC SA keep input order.

Commands wait for CBC packets as they do for GCM packets (see "Commands
and events"). Packets of the SA that are not yet dispatched when the
command starts park as for any other command, and use the context fetched
after it.

The pool takes one packet into its ring at a time, in dispatch order, and
the front editor sends packets in dispatch order. When CBC packets arrive
faster than the pool can process them (about 26 Gb/s at 1,500 bytes), the
front editor waits at the next CBC packet, so the whole input slows down,
GCM traffic included. GCM packets pass only CBC packets that are already
in the pool.

Commands and events
-------------------

Commands are written to ``CMD_WORD`` and wait in an 8-entry queue. The
block starts the oldest command only after the previous one has completed,
so commands run one at a time in queue order and each completes with one
command-done event. A command leaves the queue when it starts, and
``CMD_SPACE`` counts the free entries. ``CMD_ARG`` is copied into the queue
with ``CMD_WORD``, so you can write the next argument as soon as the
previous ``CMD_WORD`` write has been answered. A write to ``CMD_WORD``
while the queue holds 8 commands is discarded and answered with SLVERR.

.. list-table::
   :header-rows: 1

   * - Op
     - Command
     - Effect
   * - 1
     - install
     - sets the installed bit and clears the fault of the SA at once, and
       drops any cached copy without a write-back
   * - 2
     - uninstall
     - clears the installed bit at once, then writes back the SA's line if
       it is cached and frees it
   * - 3
     - invalidate
     - writes back the SA's line if it is cached, wipes its keys and frees
       it
   * - 4
     - flush
     - writes back the SA's line if it is cached and keeps it in use
   * - 5
     - SA table insert (ingress)
     - maps the key (``CMD_ARG`` as SPI, ``CMD_WORD`` bits 19:12 as LAI) to
       the SA index of the command, in the first free way of its set
   * - 6
     - SA table delete (ingress)
     - removes the entry of the key (``CMD_ARG``, LAI); the SA index is
       not used, and its completion event carries it as written

.. list-table::
   :header-rows: 1

   * - Status
     - Meaning
   * - 0x00
     - done
   * - 0x01
     - unknown or unsupported op
   * - 0x02
     - SA table insert: every way of the set is taken, so choose another SPI
   * - 0x03
     - SA table delete: no entry for the key
   * - 0x04
     - the write-back failed, or was discarded because the SA had faulted,
       or a flush found the SA faulted
   * - 0x05
     - SA table insert: the key already has an entry, which is kept

A command holds up only packets of its own SA. Packets of other SAs keep
flowing while it waits, and packets of its SA that arrive after it never
delay it.

An install, invalidate or uninstall acts on the line, and completes, only
after every packet of its SA that was dispatched before it has its
disposition. A delivered packet has its disposition when its last beat has
been taken on ``m_axis_pkt``, a dropped packet when its record has been
taken on ``m_axis_rec``, and an exception when both have been taken. This
holds in both builds and for GCM and CBC SAs alike. In ingress a commit is
not enough, because the packet must also have left. When you read the
command-done event, every such packet has therefore left the block. The
block tracks dispositions in dispatch order, so a command can also wait for
earlier packets of other SAs, and it waits while you hold ``m_axis_pkt`` or
``m_axis_rec`` low. A command on an SA that is not cached waits only for
these dispositions.

An install sets the installed bit and clears the fault at once. If the SA is
cached, its line then stops taking packets. Packets of the SA that reach
lookup from then on park on the line and do not count as dispatched, while
packets parked before the install still replay from the line. The install
waits until the earlier packets have their dispositions and no fetch, replay
or lease write of the line is in flight. It then discards the line without a
write-back and completes. If packets parked meanwhile, a new fetch is issued
for them at that point. Like every fetch, it waits for the B response of
every earlier write of the SA. If the SA faulted while the install waited,
the parked packets drop with reason 0x09 instead.

An invalidate stops the line in the same way and waits for the same
conditions. It then writes the line back with the exact number and
CHECKED_OUT clear, and overwrites the key and hash-key words with zeros.
After the write's B response it frees the line and completes, or, if packets
parked meanwhile, fetches the SA again for them and completes. That fetch
starts at SEQ. A line that holds a fault is not written back. When the
write-back fails, the invalidate completes with status 0x04, the SA is
faulted and the parked packets drop with reason 0x09.

An uninstall clears the installed bit at once, so later packets of the SA
drop as not installed. They drop in input order behind any packets of the SA
that are still parked, which are processed as usual. The uninstall waits
until the earlier packets have their dispositions and the SA's line has no
parked packet and no fetch, replay or lease write in flight. It then writes the line back with the exact
number and CHECKED_OUT clear, frees the line and completes after the write's
B response. A line that holds a fault is freed without a write-back.

A flush neither stops the line nor holds up its packets. It waits until no
fetch, replay or lease write of the line is in flight, then writes the
mutable part with CHECKED_OUT set and completes after the write's B
response. In egress the write carries the exact number and the state left by
every packet dispatched before it. In ingress the flush also waits until the
earlier packets of the SA have their dispositions, as an install does, so
the write carries every commit of a packet dispatched before the flush. It
writes what an eviction writes (see "Ingress contexts"), but with
CHECKED_OUT set. A flush of an SA that is faulted writes nothing and
completes with status 0x04, whether or not its line is still cached. A
flush of an SA that is not cached writes nothing and completes with status
0x00.

Events are 64-bit words in a 64-entry queue. You read the oldest event in
``EVT_LO`` and ``EVT_HI`` and remove it by writing ``EVT_POP``. Both words
read 0 while the queue is empty, and a pop of an empty queue is ignored.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 63:56
     - type (below)
   * - 55:52
     - zero
   * - 51:40
     - SA index
   * - 39:32
     - command tag
   * - 31:24
     - command status
   * - 23:0
     - info: command op for command done, 1 for sequence overflow, 0
       otherwise

.. list-table::
   :header-rows: 1

   * - Type
     - Event
     - Raised
   * - 1
     - soft expiry
     - a soft byte or packet limit is reached (see "Lifetimes")
   * - 2
     - hard expiry
     - the first drop for a hard limit (info 0) or for sequence overflow
       (info 1)
   * - 3
     - SA fault
     - a fetch or write of the SA's context fails, or an ingress fetch
       finds CHECKED_OUT set
   * - 4
     - command done
     - a command completes, with its tag, status, op and SA index

An SA-fault event carries tag, status and info zero. An uninstall whose
write-back fails completes with status 0x04 and also raises an SA-fault
event.

Events raised in the same cycle are queued in this order: SA cache events,
sequence events, command completions. A pop in the same cycle makes room.
When the queue is full, a new event is lost, ``EVT_LOST`` counts it and
``IRQ_STATUS.OVERFLOW`` is set, one cycle after the loss. The SA cache
holds fault events in a short queue of its own before they reach this one,
and a fault event lost there is counted and flagged in the same way. A loss
in the same cycle as a clear of ``EVT_LOST`` or ``OVERFLOW`` is kept. A clear
of ``EVT_LOST`` discards the losses made before the cycle in which both the
AW and the W handshake are done and keeps those from the cycle before BVALID
is asserted on, and a loss in between may go either way.
Events never stall traffic.

``IRQ_STATUS.EVENT`` is 1 while the queue holds an event. ``irq`` is driven
from a flop that is low in reset, and it is high in the cycle after a cycle
in which ``IRQ_STATUS & IRQ_MASK`` is not zero. A write to ``IRQ_MASK`` or
``EVT_POP``, or a write of 1 to ``IRQ_STATUS.OVERFLOW``, changes the
register in the cycle in which its BVALID is asserted, so ``irq`` follows
one cycle after BVALID, at the second rising clock edge after the later of
the AW and W handshakes.

Registers
---------

All registers are 32 bits wide. Address bits 1:0 are ignored. An access
to an unlisted address reads 0, ignores writes and answers OKAY, and so
does a read of a write-only register. Write strobes apply to RW fields and
to the OVERFLOW bit. A write to ``CMD_WORD``, ``EVT_POP`` or a write-clear
register acts whatever its data and strobes are. Every access is answered
OKAY except a write to a full command queue. Bits that the tables below do not
list read 0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - Access
     - Meaning
   * - RO
     - read only, writes are ignored
   * - RW
     - read and write
   * - WO
     - write only, reads return 0
   * - W1C
     - a written 1 clears the bit
   * - WC
     - read only, and any write clears the counter

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x0000
     - ID
     - RO
     - 0x534B0100 (egress), 0x534B0101 (ingress)
     - block and build, bit 0 is 1 in the ingress build
   * - 0x0004
     - CTRL
     - RW
     - 0x0
     - bit 0 ENABLE: start input packets at packet boundaries
   * - 0x0008
     - STATUS
     - RO
     - 0x4
     - bit 0 READY, bit 1 CMD_FULL, bit 2 EVT_EMPTY
   * - 0x0010
     - CTX_BASE_LO
     - RW
     - 0x0
     - context base bits 31:9, bits 8:0 read as 0
   * - 0x0014
     - CTX_BASE_HI
     - RW
     - 0x0
     - context base bits 63:32
   * - 0x0018
     - UDP_PORT
     - RW
     - 4500 (0x1194)
     - bits 15:0, ingress UDP encapsulation port
   * - 0x0020
     - IRQ_STATUS
     - RO, W1C
     - 0x0
     - bit 0 EVENT (RO), bit 1 OVERFLOW (W1C)
   * - 0x0024
     - IRQ_MASK
     - RW
     - 0x0
     - bits 1:0 enable the matching ``IRQ_STATUS`` bit onto ``irq``
   * - 0x0030
     - CMD_WORD
     - WO
     - none
     - bits 31:28 op, 27:20 tag, 19:12 LAI (SA table commands), 11:0 SA
       index; a write queues a command
   * - 0x0034
     - CMD_ARG
     - RW
     - 0x0
     - argument queued with the next command (SPI for SA table commands)
   * - 0x0038
     - CMD_SPACE
     - RO
     - 0x8
     - free command queue entries, 0 to 8
   * - 0x0040
     - EVT_LO
     - RO
     - 0x0
     - bits 31:0 of the oldest event
   * - 0x0044
     - EVT_HI
     - RO
     - 0x0
     - bits 63:32 of the oldest event
   * - 0x0048
     - EVT_POP
     - WO
     - none
     - a write removes the oldest event
   * - 0x004C
     - EVT_COUNT
     - RO
     - 0x0
     - events in the queue, 0 to 64
   * - 0x0050
     - EVT_LOST
     - WC
     - 0x0
     - events lost, 32 bits, saturating
   * - 0x0060
     - ECC_CORRECTED
     - WC
     - 0x0
     - corrected ECC errors in SA context words, 32 bits, saturating
   * - 0x0064
     - ECC_UNCORRECTABLE
     - WC
     - 0x0
     - uncorrectable ECC errors in SA context words, 32 bits, saturating
   * - 0x0070
     - SA_DROP_INDEX
     - RW
     - 0x0
     - bits 11:0, the SA that ``SA_DROP_COUNT`` reaches
   * - 0x0074
     - SA_DROP_COUNT
     - WC
     - 0x0
     - drop counter of the SA in ``SA_DROP_INDEX``, 32 bits, saturating
   * - 0x0200 to 0x0244
     - traffic counters
     - WC
     - 0x0
     - nine 64-bit counters, two words each (below)
   * - 0x0304 to 0x0350
     - RSN_01 to RSN_14
     - WC
     - 0x0
     - records of reason ``r`` at ``0x0300 + 4 * r``, 32 bits, saturating

``STATUS.READY`` is 0 while the per-SA drop counters are cleared after
reset, which takes 4,096 cycles from the release of the internal reset (plus
a few cycles of pipeline, at most 8), and is 1 from then on. ``CMD_FULL`` is 1
while ``CMD_SPACE`` is 0, and ``EVT_EMPTY`` is 1 while ``EVT_COUNT`` is 0.

Counters
~~~~~~~~

The traffic counters count transfers at the top-level ports. A packet is
counted at its beat with ``tlast``, and bytes are the bytes enabled by
``tkeep`` on every beat. Output packets are counted by the status in
``m_axis_pkt_tuser``, and a beat with status 0 is not counted.

.. list-table::
   :header-rows: 1

   * - Low word
     - High word
     - Name
     - Counts
   * - 0x0200
     - 0x0204
     - IN_PKTS
     - packets accepted on ``s_axis_pkt``
   * - 0x0208
     - 0x020C
     - IN_BYTES
     - bytes accepted on ``s_axis_pkt``
   * - 0x0210
     - 0x0214
     - PROCESSED_PKTS
     - packets on ``m_axis_pkt`` with status processed
   * - 0x0218
     - 0x021C
     - PROCESSED_BYTES
     - bytes on ``m_axis_pkt`` with status processed
   * - 0x0220
     - 0x0224
     - BYPASS_PKTS
     - packets on ``m_axis_pkt`` with status bypass (0 in egress)
   * - 0x0228
     - 0x022C
     - BYPASS_BYTES
     - bytes on ``m_axis_pkt`` with status bypass (0 in egress)
   * - 0x0230
     - 0x0234
     - EXCEPTION_PKTS
     - packets on ``m_axis_pkt`` with status exception
   * - 0x0238
     - 0x023C
     - EXCEPTION_BYTES
     - bytes on ``m_axis_pkt`` with status exception
   * - 0x0240
     - 0x0244
     - RECORDS
     - records on ``m_axis_rec``

The traffic counters are 64 bits wide and wrap to 0. A read of the low word
returns bits 31:0 and latches bits 63:32 of the same count, and the high
word returns that latched value until the next read of the low word of the
same counter. Read the low word first. A write to either word clears the
whole counter. The latched high word is 0 after reset and keeps its value
through a clear until the next read of the low word.

``RSN_01`` to ``RSN_14`` count the records on ``m_axis_rec`` by their reason
field, drops and exceptions alike. A record with reason 0 or above 0x14
counts only in RECORDS.

A read of a traffic or reason counter returns the transfers made before the
cycle of its AR handshake. A clear keeps the transfers made in the cycle
before BVALID is asserted and later, which start the new count, and
discards the earlier ones.

The per-SA drop counters are 4,096 words of 32 bits, reached through
``SA_DROP_INDEX`` and ``SA_DROP_COUNT``. Each counts the drop records on
``m_axis_rec`` with reason 0x07 or above whose SA index is its own. Drops
with reasons 0x01 to 0x06 are counted only by reason. A read of
``SA_DROP_COUNT`` returns the counter of the SA in ``SA_DROP_INDEX``, and a
write clears it. Write ``SA_DROP_INDEX`` and wait for its response before
you access ``SA_DROP_COUNT``. Every counter is 0 after reset. A read or
write of ``SA_DROP_COUNT`` made before ``STATUS.READY`` is 1 is answered
when the clearing ends.

The per-SA counters share one RAM port between records and your accesses.
While an access waits for the port, the block holds ``m_axis_rec_tvalid``
low after each transfer, for at most two cycles per access. No record and
no access is lost.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - a read of ``SA_DROP_COUNT`` and drop records of its SA
     - records transferred up to the cycle of the AR handshake are
       included, records from the first RVALID cycle on are not, and a
       record in between may go either way
   * - a write of ``SA_DROP_COUNT`` and drop records of its SA
     - records transferred up to the cycle in which both the AW and the W
       handshake are done are cleared, records from the first BVALID cycle
       on are counted, and a record in between may go either way
   * - a read and a write of the same counter at the same time
     - the read returns the value before or after the clear, and which one
       is free
   * - drop records of one SA in consecutive cycles
     - each is counted, one record per cycle

``ECC_CORRECTED`` and ``ECC_UNCORRECTABLE`` count context reads with a
corrected or an uncorrectable word, as "Context errors" states. The 32-bit counters (``EVT_LOST``, the ECC
counters, the reason counters and the per-SA counters) stop at 0xFFFFFFFF
until they are cleared.

Protocol model checks
---------------------

The rules above for fetches, lease writes, write-backs and resets are
model-checked with rumur by ``make model``.

``model/sa_messages.m`` models the messages between two cache lines, two SAs
and host memory: fetch reads, lease writes, renewals, flushes, eviction
write-backs, B responses with errors, install, and one block reset through
the isolation bridge with complete or torn write bursts. A B response that a
line does not expect is an error. It checks that no sequence number is sent
twice, that one SA has at most one line, that the cache never passes its
lease, and that host memory never restarts an SA below a number already
sent. It leaves out packet data, lifetimes, ECC, invalidate and more than one
reset and one write error, and bounds numbers to 12 with a lease step of 2.

``model/sa_pipeline.m`` models the ingress lookup, dispatch pre-check, crypto
latency, commit read and write stages and the write-back snapshot cycle by
cycle, for one line shared by two SAs, a two-bit window, sequence numbers 1
to 3 and four arrivals. ICV failures and single-bit errors at dispatch are
chosen freely. It checks that no number is accepted twice. It leaves out
ESN, the refetch after an uncorrectable error and more than one line.

The models settled these rules, which the specification states above:

- An egress line is written back on every eviction, because host memory
  holds the SA checked out from the lease write on. Dropping a clean line
  made every refetch skip a whole lease.
- A line with a lease write in flight is never a victim, so a lease response
  always finds its own SA.
- A flush waits for the SA's lease-write response. Without the wait, host
  memory goes back to the older lease and a reset then repeats numbers.
- An ingress packet counts on its line until its commit write has landed,
  and scrubs pass through the commit pipeline. Releasing at the commit
  verdict lets a write-back miss the committed bit.
