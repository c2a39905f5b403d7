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

The ingress build and the AES-CBC with HMAC-SHA-256-128 path are specified
here where their rules touch the egress build. Their full packet rules are
not specified yet.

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
``s_axis_pkt`` accepts a beat only when ``STATUS.READY`` is 1 and
``CTRL.ENABLE`` is 1. ``STATUS.READY`` rises at most 4,200 cycles after the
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
     - level interrupt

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
(reasons 0x01 to 0x05) are not ordered with the packets of their SA index.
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
     - SA not installed
     - both
     - drop
   * - 0x09
     - SA faulted since its last install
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
     - cipher not supported by this release (CBC with HMAC SAs)
     - both
     - drop

Checks apply in this order: oversize, malformed, fragment, IPv4 options,
IPv6 extension header, then the SA checks (not installed or faulted, context
not valid, cipher, hard lifetime, sequence overflow). A packet gets the first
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
current counts and flags. CBC SAs are fetched and leased like GCM SAs before
their packets are dropped with reason 0x13. The cache never
sends a number above the LEASE held in host memory. When fewer than 32,768
numbers remain below the lease, the block writes LEASE + 65,536 ahead of
need. LEASE saturates at the largest number. A packet whose number would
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
while packets of other SAs pass. A context is read with one burst of 8 beats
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

The key and hash-key material is never readable through any port.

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

Ingress rules fixed ahead of the ingress build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The GCM nonce is the salt followed by the 8-byte IV carried in the packet,
  which need not equal the sequence number.
- The ingress fetch sets CHECKED_OUT before the first commit, and eviction or
  invalidate clears it. A fetch that is not an in-place refetch and finds it
  set faults the SA, which then stays refused until the host installs new
  keys.
- An ECC scrub of the window is a read-modify-write ordered with commits of
  the same line, so a scrub never restores a bit that a commit cleared or
  clears one it set.
- UDP-encapsulated transport packets get the context's checksum adjustment
  applied to a TCP checksum or a non-zero UDP checksum (RFC 3948 section
  3.1.2).

Commands and events
-------------------

Commands are written to ``CMD_WORD`` and executed in order. Each completes
with one command-done event.

.. list-table::
   :header-rows: 1

   * - Op
     - Command
     - Effect
   * - 1
     - install
     - drops any cached copy of the SA without a write-back, clears its
       fault, and sets its installed bit
   * - 2
     - uninstall
     - clears the installed bit, then waits until the SA has no packet in
       flight, writes back its line if cached and frees it
   * - 3
     - invalidate
     - not supported by this release (status 0x01)
   * - 4
     - flush
     - not supported by this release (status 0x01)
   * - 5, 6
     - SA table insert and delete (ingress)
     - not supported by this release (status 0x01)

.. list-table::
   :header-rows: 1

   * - Status
     - Meaning
   * - 0x00
     - done
   * - 0x01
     - unknown or unsupported op
   * - 0x04
     - the write-back failed, and the SA is faulted

Events are 64-bit words in a 64-entry queue.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 63:56
     - type: 1 soft expiry, 2 hard expiry, 3 SA fault, 4 command done
   * - 51:40
     - SA index
   * - 39:32
     - command tag
   * - 31:24
     - command status
   * - 23:0
     - info: command op for command done, 1 for sequence overflow, 0
       otherwise

An SA-fault event carries tag, status and info zero. An uninstall whose
write-back fails completes with status 0x04 and also raises an SA-fault
event.

When the queue is full, a new event is lost, ``EVT_LOST`` counts it and
``IRQ_STATUS.OVERFLOW`` is set, one cycle after the loss. Events raised in
the same cycle are queued in this order: SA cache events, sequence events,
command completions. A pop in the same cycle makes room. A loss in the same
cycle as a clear of ``EVT_LOST`` or ``OVERFLOW`` is kept. Events never stall
traffic.

Registers
---------

All registers are 32 bits wide. Address bits 1:0 are ignored. An access to
an unlisted address reads 0, ignores writes and answers OKAY, and so does a
read of a write-only register. Write strobes apply to RW fields and to the
OVERFLOW bit. A write to ``CMD_WORD``, ``EVT_POP`` or a write-clear register
acts whatever its strobes are.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x534B0100 (egress), 0x534B0101 (ingress)
     - bit 0 is 1 in the ingress build
   * - 0x0004
     - CTRL
     - RW
     - 0
     - bit 0 ENABLE: accept input packets
   * - 0x0008
     - STATUS
     - RO
     - 0x4
     - bit 0 READY, bit 1 CMD_FULL, bit 2 EVT_EMPTY
   * - 0x0010
     - CTX_BASE_LO
     - RW
     - 0
     - context base bits 31:0, bits 8:0 read as 0
   * - 0x0014
     - CTX_BASE_HI
     - RW
     - 0
     - context base bits 63:32
   * - 0x0018
     - UDP_PORT
     - RW
     - 4500
     - bits 15:0, ingress UDP encapsulation port
   * - 0x0020
     - IRQ_STATUS
     - RO, W1C
     - 0
     - bit 0 EVENT (queue not empty, not writable), bit 1 OVERFLOW (sticky,
       write 1 to clear)
   * - 0x0024
     - IRQ_MASK
     - RW
     - 0
     - bit 0 and bit 1 enable the matching status bit onto ``irq``
   * - 0x0030
     - CMD_WORD
     - WO
     - none
     - bits 31:28 op, 27:20 tag, 11:0 SA index; a write pushes a command
   * - 0x0034
     - CMD_ARG
     - RW
     - 0
     - argument of the next command (SA table commands)
   * - 0x0038
     - CMD_SPACE
     - RO
     - 8
     - free command queue entries
   * - 0x0040
     - EVT_LO
     - RO
     - 0
     - bits 31:0 of the oldest event (0 when empty)
   * - 0x0044
     - EVT_HI
     - RO
     - 0
     - bits 63:32 of the oldest event (0 when empty)
   * - 0x0048
     - EVT_POP
     - WO
     - none
     - a write removes the oldest event
   * - 0x004C
     - EVT_COUNT
     - RO
     - 0
     - events in the queue
   * - 0x0050
     - EVT_LOST
     - RO, write clears
     - 0
     - events lost to a full queue, saturating
   * - 0x0060
     - ECC_CORRECTED
     - RO, write clears
     - 0
     - corrected ECC errors, saturating

A write to ``CMD_WORD`` while the queue holds 8 commands is discarded and
answered with SLVERR. ``irq`` is high while ``IRQ_STATUS & IRQ_MASK`` is not
zero.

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
