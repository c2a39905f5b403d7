Microarchitecture
=================

Skive-IPsec is built twice from one set of units. This document fixes the
connections between the units of both builds. The ports, registers and
host-memory formats seen by users are specified in the interface
specification (``doc/interface.rst``). Every name below is a port of the unit
that drives it, and the top level connects ports of the same name.

All units run on ``clk`` with the synchronized active-low reset ``rst_n``.
Every channel is a valid and ready handshake unless it is called a pulse.
A pulse channel has no ready, and its receiver must always accept it.

Conventions
-----------

Stream bytes follow AXI4-Stream order. Byte ``k`` of a beat is
``tdata[8*k+7:8*k]``, and ``tkeep`` is contiguous from byte 0.

AES blocks, keys, round keys, GHASH values and hash states follow NIST byte
order. Byte 0 of a 16-byte block is bits ``[127:120]``. The function
``sk_bswap128`` in ``sk_aes_func.vh`` converts between the two orders.

Round keys are carried as one 1,920-bit bus, ``rk``, with round key ``i``
in ``rk[128*i +: 128]``. AES-128 uses round keys 0 to 10. The CBC pool
takes only two of them per job (see "CBC pool").

Host-memory contexts are little-endian 64-bit words except the template,
salt and keys, which are byte strings. Byte ``b`` of a 256-bit AXI beat is
``data[8*b+7:8*b]``.

Common library (``rtl/common``)
-------------------------------

.. list-table::
   :header-rows: 1

   * - Module
     - Ports and behaviour
   * - ``sk_ram_sp``
     - Parameters ``DEPTH``, ``WIDTH``, ``ADDR_W``. Ports ``clk``, ``en``,
       ``we``, ``addr``, ``wdata``, ``rdata``. One-port RAM. Read data is
       valid only in the cycle after ``en`` with ``we`` low and is undefined
       in every other cycle, including the one after a write. The simulation
       array is ``mem``.
   * - ``sk_ram_1r1w``
     - Parameters ``DEPTH``, ``WIDTH``, ``ADDR_W``. Ports ``clk``, ``wr_en``,
       ``wr_addr``, ``wr_data``, ``rd_en``, ``rd_addr``, ``rd_data``. Read
       data is valid only in the cycle after ``rd_en`` and is undefined in
       every other cycle. A read of the address written in the same cycle
       returns an undefined word, because the register-file macro promises
       neither the old nor the new one. The simulation array is ``mem``.
   * - ``sk_fifo``
     - Parameters ``WIDTH``, ``DEPTH`` (power of two), ``CNT_W``. Ports
       ``clk``, ``rst_n``, ``in_valid``, ``in_ready``, ``in_data``,
       ``out_valid``, ``out_ready``, ``out_data``, ``count``. Flop storage,
       first word fall-through, ``in_ready`` is ``count != DEPTH``.
   * - ``sk_bank_ram``
     - Parameters ``DEPTH``, ``WIDTH``, ``BANKS``, ``ADDR_W``. Ports ``clk``,
       ``rst_n``, ``wr_valid``, ``wr_ready``, ``wr_addr``, ``wr_data``,
       ``rd_valid``, ``rd_addr``, ``rd_data``. One write and one read per
       cycle from ``BANKS`` one-port banks interleaved by the low address
       bits. Reads are always taken, and their data is valid only in the
       second cycle after the request. Writes
       wait in a four-entry queue while a read holds their bank, and
       ``wr_ready`` is low only when the queue is full. A read sees every
       write accepted in an earlier cycle, including one still queued, and
       returns the old word for a write accepted in the same cycle.
       ``DEPTH`` is ``2**ADDR_W`` and ``BANKS`` a power of two of at least 2.
   * - ``sk_secded_enc``
     - ``data[63:0]`` to ``code[71:0]``, combinational (72,64) Hsiao code.
       ``code[63:0]`` is the data and ``code[71:64]`` the check bits.
   * - ``sk_secded_dec``
     - ``code[71:0]`` to ``data[63:0]``, ``corrected``, ``uncorrectable``,
       combinational. A non-zero syndrome that matches no column is
       uncorrectable.
   * - ``sk_rst_sync``
     - ``clk``, ``rst_n_in``, ``rst_n_out``. Asserts at once, releases after
       two clock edges.
   * - ``sk_aes_func.vh``
     - Functions ``sk_aes_rcon``, ``sk_aes_shift_rows``,
       ``sk_aes_mix_columns``, their inverses and ``sk_bswap128``. Included
       inside a module body.

The reference functions that only testbenches call (the table S-box,
``sk_aes_enc_round``, ``sk_aes_dec_round``, ``sk_aes_key_step`` and
``sk_gf128_mul``) are in ``dv/include/sk_aes_ref.vh``, outside the RTL, so
coverage does not count them.

RAMs larger than 4,096 bits are always instantiated through ``sk_ram_sp``
or ``sk_ram_1r1w``. The testbench injects ECC errors by flipping bits of
``mem`` in these models.

A unit that needs read data for longer than its valid cycle must register
it in that cycle. The simulation models drive X wherever read data is
undefined. Under Verilator, which has no X, and in any simulator run with
``+sk_ram_random``, they drive a new random word every cycle instead, so
that a unit that samples read data late also fails in two-state
simulation. The random words come from a seed of the model's own
(``+sk_ram_seed=<n>``, default 1) and leave the testbench's random sequence
unchanged. The macro branch (``SK_SYNTH_MACROS``) is not affected.

Packet store (``sk_buf``)
-------------------------

``sk_buf`` owns ``s_axis_pkt``. It stores each packet in a chain of 256-byte
pages and taps every accepted beat to the parser.

.. list-table::
   :header-rows: 1

   * - Port group
     - Direction
     - Signals
   * - input stream
     - in
     - ``s_axis_pkt_tvalid``, ``s_axis_pkt_tready``, ``s_axis_pkt_tdata``,
       ``s_axis_pkt_tkeep``, ``s_axis_pkt_tlast``, ``s_axis_pkt_tuser[15:0]``
       (the top pads the build's tuser to 16 bits)
   * - input hold
     - in
     - ``frm_in_hold`` (level). While high no beat is accepted at a packet
       start. It is raised by the parser when its descriptor FIFO is full and
       by ``sk_evt`` while disabled or sweeping.
   * - tap (pulse)
     - out
     - ``buf_tap_valid``, ``buf_tap_data``, ``buf_tap_keep``,
       ``buf_tap_last``, ``buf_tap_user[15:0]``, ``buf_tap_first``,
       ``buf_tap_handle[7:0]`` (first page of the packet),
       ``buf_tap_oversize`` (with ``buf_tap_last``: more than 9,216 bytes)
   * - read request
     - in
     - ``frm_rd_valid``, ``buf_rd_ready``, ``frm_rd_handle``,
       ``frm_rd_len[13:0]``, ``frm_rd_discard``
   * - read data
     - out
     - ``buf_rd_tvalid``, ``frm_rd_tready``, ``buf_rd_tdata``,
       ``buf_rd_tkeep``, ``buf_rd_tlast``

The tap follows acceptance by one cycle. A read request may be made from the
cycle of the packet's ``buf_tap_last`` on. It streams the packet
(``ceil(len/32)`` beats, at most 288, the last beat's keep taken from
``len``) and frees its pages as they are read, following the stored page
chain to its end. Reads of two or more beats follow each other without a
gap. With ``frm_rd_discard`` set no data is
returned and the pages are freed at one per cycle. Oversize packets keep
only their first 9,216 bytes. Requests may name handles in any order.

Parser and front editor (``sk_frm`` egress)
-------------------------------------------

The parser (``sk_frm_parse``) watches the tap and at ``tlast`` pushes one
descriptor into a FIFO toward ``sk_sac``. It assigns the 16-bit input ordinal.

.. list-table::
   :header-rows: 1

   * - Descriptor field
     - Bits
     - Meaning
   * - ``dsc_handle``
     - 8
     - First page
   * - ``dsc_len``
     - 14
     - Input length in bytes (9,216 when oversize)
   * - ``dsc_sa``
     - 12
     - SA index (egress ``tuser``)
   * - ``dsc_ord``
     - 16
     - Input ordinal
   * - ``dsc_v6``
     - 1
     - Inner IP version is 6
   * - ``dsc_hlen``
     - 7
     - Inner header length (20 or 40)
   * - ``dsc_proto``
     - 8
     - IPv4 protocol or IPv6 next header
   * - ``dsc_tos``
     - 8
     - IPv4 TOS or IPv6 traffic class
   * - ``dsc_kind``
     - 2
     - ``SK_KIND_PROCESS``, ``SK_KIND_EXCEPTION`` or ``SK_KIND_DROP``
   * - ``dsc_rsn``
     - 8
     - Reason for exception or drop

The descriptor channel to ``sk_sac`` is ``frm_dsc_valid``, ``sac_dsc_ready``
and the fields above with prefix ``frm_``.

The front editor (``sk_frm_front``) takes dispatched jobs in order, reads the
packet from ``sk_buf`` and sends one stream item per job to ``sk_gcm``:

- process: in transport mode the inner IP header as clear beats (one beat of
  20 bytes for IPv4, two beats of 32 and 8 bytes for IPv6), then the payload
  (tunnel: the whole inner packet, transport: the bytes after the header)
  followed by padding 1, 2, 3 and so on, the pad length and the next header,
  aligned to byte 0 and packed, so the text is ``text_len`` bytes;
- exception: the packet unchanged;
- drop: one beat with ``tkeep`` and ``tdata`` zero and ``tlast`` set, and
  the packet's pages are freed with a discard request.

The front stream is ``frm_fe_tvalid``, ``frm_fe_tdata``, ``frm_fe_tkeep``,
``frm_fe_tlast``, ``frm_fe_clear`` (this beat is a clear header beat),
``frm_fe_kind[1:0]`` and ``frm_fe_cbc``, which is constant over an item and
set on the items of CBC process jobs. For CBC the pad runs to 15 bytes, so
the text is a multiple of 16. The top sends the text beats of CBC items to
``sk_cbh`` and every other beat to ``sk_gcm``. The clear header beats of a
CBC item are accepted at once and tapped into the back editor
(``frm_fe_tap_valid``), which keeps them in pool order, because the pool
carries one clear beat at most and an IPv6 header needs two.

Dispatch job (``sk_sac`` to the data side)
------------------------------------------

Dispatch issues exactly one job per descriptor, in one order, on one channel
``sac_job_valid`` / ``sac_job_ready``. The top routes it to three receivers:
the front-editor job FIFO, the back-editor job FIFO and, for GCM process jobs
only, the ``sk_gcm`` key job. ``sac_job_ready`` is the AND of the readies
that the job needs, and no receiver's ready depends on its valid.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Receivers
     - Meaning
   * - ``job_kind``
     - 2
     - all
     - process, exception or drop
   * - ``job_rsn``
     - 8
     - back
     - reason for exception or drop
   * - ``job_handle``
     - 8
     - front
     - packet handle
   * - ``job_len``
     - 14
     - front, back
     - input length
   * - ``job_text_len``
     - 14
     - front, gcm, back
     - plaintext length with pad and trailer (process only)
   * - ``job_pad_len``
     - 8
     - front
     - number of pad bytes
   * - ``job_next_hdr``
     - 8
     - front
     - trailer next header (4, 41 or the inner protocol)
   * - ``job_v6``, ``job_hlen``, ``job_tos``
     - 1, 7, 8
     - front, back
     - inner header facts from the descriptor
   * - ``job_sa``, ``job_ord``
     - 12, 16
     - back
     - SA index and ordinal
   * - ``job_tunnel``, ``job_outer_v6``, ``job_udp``, ``job_esn``,
       ``job_dscp_set``
     - 1 each
     - back
     - SA flags
   * - ``job_spi``
     - 32
     - gcm, back
     - SPI
   * - ``job_seq``
     - 64
     - gcm, back
     - assigned sequence number
   * - ``job_tpl``
     - 512
     - back
     - template bytes, byte ``b`` at ``[8*b+7:8*b]``
   * - ``job_key256``
     - 1
     - gcm
     - AES-256
   * - ``job_rk``
     - 1,920
     - gcm, cbh
     - round keys (the CBC pool takes two of them, see "CBC pool")
   * - ``job_hk``
     - 512
     - gcm, cbh
     - GCM: H in ``[127:0]`` and H squared in ``[255:128]``. CBC: the HMAC
       ipad state in ``[255:0]`` and the opad state in ``[511:256]``
   * - ``job_cbc``
     - 1
     - all
     - process job of a CBC SA (0 on every other job)
   * - ``job_salt``
     - 32
     - gcm
     - salt, first nonce byte in ``[31:24]``
   * - ``job_esn``
     - 1
     - gcm, back
     - 64-bit numbers in the AAD

The padded length is ``text_len = L + pad + 2``, rounded up to a multiple of
4 for GCM and of 16 for CBC, where ``L`` is the input length in tunnel mode
and the input length less ``hlen`` in transport mode. The key job goes to
``sk_gcm`` for GCM process jobs and to ``sk_cbh`` for CBC process jobs.

The receivers' ports are ``frm_fj_ready`` (front), ``frm_bj_ready`` (back)
and ``gcm_kj_ready``. Each receiver latches the fields it needs when its
valid (``sac_fj_valid``, ``sac_bj_valid``, ``sac_kj_valid``) is high.

GCM datapath (``sk_gcm``)
-------------------------

The key job starts the keystream generator. It generates ``E(K, J0)`` and
``ceil(text_len/16)`` counter blocks for each GCM process job and writes them
into the keystream FIFO. The data side pairs each process item of the front
stream, in order, with the next packet of keystream. Exception and drop items
pass through unchanged, as do clear beats.

``job_text_len`` is at least 4. A process item is its clear beats, then
exactly ``ceil(text_len/32)`` text beats with ``tlast`` on the last. Text
bytes past ``text_len`` are cleared from ``tkeep`` and zeroed. At most 16
packets are between key-job acceptance and tag delivery, and the keystream
costs ``ceil((ceil(text_len/16) + 1) / 2)`` cycles per packet.

The output stream to the back editor is ``gcm_be_tvalid``, ``frm_be_tready``,
``gcm_be_tdata``, ``gcm_be_tkeep``, ``gcm_be_tlast``, ``gcm_be_clear`` and
``gcm_be_kind``. The tag leaves on its own channel, ``gcm_tag_valid``,
``frm_tag_ready``, ``gcm_tag[127:0]`` (NIST order), one per process packet in
order, after that packet's last data beat.

Back editor (``sk_frm_back``)
-----------------------------

The back editor keeps two job queues in RAM: 256 entries for the items of
the GCM stream (every job that is not a CBC process job) and 32 for CBC
jobs. ``sk_frm_back_merge`` takes the next item at an item boundary from
the GCM stream or from the pool, alternating when both have one ready. It
grants a stream only when that stream's first beat (``gcm_be_tvalid``) or
completion (``cbh_pkt_valid``) is present, so a job waiting for an item
that has not arrived never blocks the other stream. The editor writes the
item into its 32 KiB hold buffer and sends it once its tag has arrived (a
pool item has its IV and ICV with its completion), with the outer header,
UDP header, ESP header, IV and ICV. A CBC packet carries the 16-byte IV of
``cbh_pkt_iv``. The line of each CBC job waits in a 64-entry queue beside
the job queues. A one-bit flag per header entry marks the pool packets, and
when the last beat of a marked packet is taken on ``m_axis_pkt``, the editor
pulses ``frm_rel_valid`` one cycle later with the line at the head of that
queue (``frm_rel_line``). ``sk_sac`` lowers the line's dispatched count then,
not at dispatch, so a command on the SA waits until its packets have left.
The back editor never drops a pool packet, so every pool job ends in exactly
one release, in dispatch order.

The back editor also reports every job's disposition to ``sk_sac`` as a
pulse ``frm_disp_valid``, with ``frm_disp_pool`` set for a pool job.
``sk_frm_back_disp`` holds one entry per planned job (path, packet
expected, record expected) in a 32-entry queue, and retires the oldest
entry once its packet's last beat and its record have been taken. Packets
leave in planning order and so do records, but a record can pass an earlier
packet. The module therefore counts packet ends and record handshakes ahead
of the entries and hands them to the oldest entry that needs them. Planning
stops while the queue is full. Every job yields exactly one pulse, drops and
exceptions included, and the pulses of each path come in dispatch order. The editor emits ``m_axis_pkt`` and
one record per drop or exception through ``frm_rec_valid``, ``evt_rec_ready``,
``frm_rec_data[63:0]``. It keeps the 16-bit IPv4 identification counter.

SA cache (``sk_sac``) and sequence state (``sk_seq``)
-----------------------------------------------------

``sk_sac`` holds ``sk_sac_ctl`` and ``sk_sac_mem``. ``sk_sac_ctl``
connects ``sk_sac_lines`` (the line table: valid, tag, state, dispatched and
parked counts, dirty, fault and lease-write flags), ``sk_sac_refetch``
(below), ``sk_sac_lookup`` (lookup stage, victim
choice through ``sk_sac_plru``, snapshot count), ``sk_sac_park`` (descriptor
RAM, park lists, replay queue), ``sk_sac_dispatch`` (context RAMs with
SECDED, dispatch pipeline, job queue) and ``sk_sac_cmd`` (installed and
fault maps, commands, SA-fault events). ``sk_sac_mem`` holds the AXI4
master, fill slots with receive buffers, the fill engine and write-back
slots. ``sk_seq`` (egress) or ``sk_seq_ing`` (ingress) sits beside
``sk_sac_ctl`` and owns the sequence state RAM. A command pins only its own
line. ``sac_evt_lost`` counts SA-fault events that found the command
block's 8-entry queue full, and ``sk_evt`` adds it to ``EVT_LOST``.

The lookup takes one descriptor every other cycle. A process descriptor
that misses in a set with no free way goes to the lookup's wait queue
(``WAIT_DEPTH``, 8 descriptors in flops, oldest at entry 0) and the lookup
takes the next one. A later descriptor joins the queue too if an entry has
its SA, or if it misses and an entry has its set. The lookup keeps a
registered map of the sets that have a free way, built from the line table
with the command's pinned line taken out. An entry is ready when its set has
a free way, or when a line has been allocated for its SA since it joined,
and no older entry has its SA. The oldest ready entry is looked up again,
alternating with new descriptors. It leaves the queue when its lookup
completes, and keeps its place if the way was taken meanwhile. The lookup
takes a new descriptor only while the queue has room, so a full queue holds
``sac_dsc_ready`` low until an entry leaves.

The lookup writes a parked descriptor into the descriptor RAM in its
decision cycle, and ``sk_sac_park`` links it into the line's list one cycle
later from registers, so that the lookup decision does not drive the write
decode of the 256 link registers. A flag per line records whether the list
holds a linked descriptor. The replay walker takes a descriptor whose link
is still pending, or one parked in the same cycle, by its handle. The
lookup parks at most every other cycle, so at most one link is pending.

``sk_sac_refetch`` holds 13 refetch slots, one per fill slot and five more.
When dispatch finds an uncorrectable word on a clean line, a free slot takes
the line, and the packet with every later packet of the line that reaches
dispatch is parked again into the slot's 8-entry queue. The queues of all
slots share one register file (``sk_ram_1r1w``, 104 words), read into a head
register one descriptor at a time. The slot asks for a fill of the same line,
without a victim and without a lease write, and pulses ``rf_hold_valid`` to
``sk_seq_ing``. Refetch requests go to ``sk_sac_mem`` like any fill and wait
while every fill slot is busy. When the fill is written, the replay walker
takes the slot's queue first and the line's park list second. A commit-time
error report (``seq_cm_unc_valid``) on a clean line starts the same refetch,
and waits for a free slot if there is none. On a dirty line, or when the
refetch read fails, the SA faults and ``rf_fault_valid`` releases the held
commits as refused. A line becomes dirty at its first processed packet in
egress and its first accepted commit in ingress, or at a hard-limit drop.

A slot must be free for every read that can still report an error. Dispatch
admits a context read at most every other cycle, and the read reports its
error five cycles later, so up to four reads can report after the free count
was sampled, and one commit report can come on top. ``rf_room`` is
registered high while at least five slots are free. While two to four are
free it is high only when no park-list or lookup read was admitted in the
last six cycles, so dispatch reads one context at a time, and with fewer it
stays low. Dispatch holds park-list and lookup packets that would read a
context while ``rf_room`` is low. Re-parked packets and packets of lines
that are already refetching still pass. The single-read mode keeps the
lookup queue moving, which the slots that wait for its older hits need. If
the dispatch pipeline grows, ``RF_REPORT`` and the guard in
``sk_sac_refetch`` must grow with it. The refetch checker asserts that an
error on a clean line always finds a free slot.

``sk_sac_ctl`` to ``sk_sac_mem``:

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals
   * - fill request
     - ``ctl_fill_valid``, ``mem_fill_ready``, ``ctl_fill_sa``,
       ``ctl_fill_line``. ``sk_sac_mem`` accepts when a fill slot is free,
       and issues the read only after the last B of every write of that SA.
   * - fill done
     - ``mem_fd_valid``, ``ctl_fd_ready``, ``mem_fd_line``, ``mem_fd_sa``,
       ``mem_fd_err`` (AXI error), and the decoded line: ``mem_fd_flags[31:0]``,
       ``mem_fd_spi``, ``mem_fd_salt``, ``mem_fd_limits[255:0]`` (soft bytes,
       hard bytes, soft packets, hard packets from bit 0 up),
       ``mem_fd_rk[1919:0]``, ``mem_fd_hk[511:0]`` (H in ``[127:0]``, H
       squared in ``[255:128]``), ``mem_fd_tpl[511:0]``,
       ``mem_fd_mut[511:0]`` (context bytes 0xC0 to 0xFF as read),
       ``mem_fd_win[1023:0]``
   * - write request
     - ``ctl_wr_valid``, ``mem_wr_ready``, ``ctl_wr_sa``, ``ctl_wr_line``,
       ``ctl_wr_kind`` (lease, evict, flush), ``ctl_wr_mut[511:0]``,
       ``ctl_wr_win[1023:0]``, ``ctl_wr_win_en``, ``ctl_wr_faulted`` (the
       write's line holds its SA and is marked faulted)
   * - fault bus
     - ``ctl_flt_valid[4:0]``, ``ctl_flt_sa[59:0]``, one entry per fault
       source
   * - write done (pulse)
     - ``mem_wd_valid``, ``mem_wd_line``, ``mem_wd_sa``, ``mem_wd_kind``,
       ``mem_wd_err``, ``mem_wd_cancel`` (a discarded write, reported with
       ``mem_wd_err`` set)

``sk_sac_ctl`` talks to ``sk_seq`` over its own channels: a sequence
operation per dispatched packet, the result five stages later, the state
write at fill, lease renewals and write-back snapshots. ``sk_seq`` forms
every mutable-part image, so ``ctl_wr_mut`` comes from it. Egress lines have
no dirty bit. Every eviction writes back, because host memory holds the SA
checked out from the lease write on. A line with a lease write in flight is
never a victim. A fill waits until every snapshot taken before it has been
issued as a write.

``sk_sac_mem`` writes with AWID 0 only and keeps the write order. It reads
with ARID equal to the fill slot. ``ctx_base`` comes from ``sk_evt``.

Faults
~~~~~~

Every fault source drives one entry of the fault bus in ``sk_sac_ctl``, with
the SA it concerns: a dispatch fault (``dsp_flt``), a failed write of any
kind (``mem_wd_err`` without ``mem_wd_cancel``), a failed fetch
(``mem_fd_err`` or a spoiled refetch), a lost snapshot (``seq_snap_fail``)
and a commit fault (``cm_flt``). ``sk_sac_cmd`` takes the bus to clear the
installed bit, set the fault and raise the event. ``sk_sac_lines`` takes it
to mark bad the line that holds the SA, found by set and tag rather than by
the line the source names, because a write that fails may belong to an
earlier line of the SA while a new fetch of it is already under way. The tag
compared is the one the line has from the next cycle on, so an allocation in
the fault cycle is marked when it is for the faulted SA and left clean when
it is for another. A failed fetch or first lease marks nothing, because those
drop the parked packets through ``ln_drop_flt``. ``sk_sac_lookup`` takes the
bus too, so that a descriptor under decision sees its SA's fault at once, as
it sees a command's map change.

A bad line dispatches no packet of its SA, so no renewal is asked after the
fault. It is reaped without a snapshot once idle, an uninstall or invalidate
frees it without a write-back, and a flush completes with status 0x04. A bad
line that is still fetching has its first lease cancelled (below), and the
failed-lease path then drops its parked packets with reason 0x09.

A write that was queued before the fault is stopped in ``sk_sac_mem``. Each
of the four write-back slots (a ring with tail, address, data and head
pointers) has a sticky cancel bit. It is set when the slot is taken for a
write whose line is bad (``ctl_wr_faulted``), whose SA is on the fault bus,
or whose SA matches a failing B handshake in this or the previous cycle,
because that response reaches the fault bus only two cycles later. It is
also set on a waiting slot whose address is not loaded yet when the fault
bus or a failing B handshake names its SA. No address is loaded in a cycle
with a fault bus entry or a failing B handshake. The address and data
pointers pass over a cancelled slot, and the head retires it in slot order
as a done with ``mem_wd_err`` and ``mem_wd_cancel`` set. ``m_axi_bready`` is
low while the slot that the next B response would belong to is cancelled,
so responses keep matching slots. The bit is sticky because an install
clears the SA's fault at its probe, and a write queued before the fault must
stay discarded after it.

A cancelled done counts as a failed write everywhere except in the fault
bus: the command tickets stay in step and a command whose own write was
cancelled completes with 0x04, ``sk_seq`` keeps ``renew_pending``, and
``ln_wr_busy`` clears. It is not a new fault, since the SA may have been
installed again meanwhile.

A write still in the sequence unit's queue when its SA faults is caught at
the slot by ``ctl_wr_faulted``, which needs the line to hold the SA when the
write reaches ``sk_sac_mem``. A renewal keeps ``ln_wr_busy`` set, and a
line is allocated to another SA only once every snapshot has become a
write. A bad line is reaped only at ``snap_clear`` for the same reason. An
uninstall frees its line at the snapshot, but it starts only after the
earlier writes of its SA are answered and the line has no packets, so
nothing can fault the SA while that write waits.

Commands (``sk_evt`` to ``sk_sac``)
-----------------------------------

``evt_cmd_valid``, ``sac_cmd_ready``, ``evt_cmd_op[3:0]``,
``evt_cmd_sa[11:0]``, ``evt_cmd_tag[7:0]``. Completion is a pulse
``sac_cmd_done``, ``sac_cmd_done_tag``, ``sac_cmd_done_status``,
``sac_cmd_done_op``, ``sac_cmd_done_sa``.

``sk_sac_cmd`` fences commands behind dispositions. It counts the jobs taken
from the job queue by path (a CBC process job goes to the pool, every other
job to the GCM stream) and the back editor's ``frm_disp_valid`` pulses by
path, in 16-bit counters. An install, invalidate or uninstall, and a flush
in ingress, copies both job counts once its line has settled, and acts only
when both disposition counts have reached the copy. Both paths are in order
from the job queue to the back editor, so a count that reaches the copy
means that every earlier job of that path has its disposition. A line's
dispatched count is lowered no earlier than the cycle its job is taken, so
a settled line has no job of its SA left before the job queue's output, and
the copy covers every packet of the SA dispatched before the command. If
the line leaves the settled state before the fence is met, the copy is
taken again. A command whose SA is not cached, or whose line was taken by
another SA, copies the counts when it finds that and completes once they
are reached. A probe that misses while every job taken so far has its
disposition completes at once.

The fence counts jobs of every SA, so a command can also wait for earlier
packets of other SAs. It never stops traffic, and eviction does not use it.
An egress GCM line is still released when its job is taken, so a victim
waits for nothing but its dispatch. Drops of an SA that is not installed
carry no line count. One that is still between lookup and the job queue's
output when the command copies the counts is not waited for.

Events (to ``sk_evt``, pulses)
------------------------------

``sac_evt_valid``, ``sac_evt_data[63:0]`` and ``seq_evt_valid``,
``seq_evt_data[63:0]`` in the event word format of the interface
specification. ``sk_evt`` queues both in the same cycle. ``sac_ecc_corr``
is the number of errors corrected in the cycle (0 to 3).

Registers to units
------------------

``evt_enable``, ``evt_ctx_base[63:0]``, ``evt_udp_port[15:0]`` and
``evt_ready`` (the counter sweep is done). ``sk_evt`` presents one command
at a time on ``evt_cmd_*``, with ``evt_cmd_lai[7:0]`` from ``CMD_WORD``
bits 19:12, and takes the next only after the done pulse. It taps the
handshakes of ``s_axis_pkt`` and ``m_axis_pkt`` for its traffic counters
and the record stream for its reason and per-SA counters.
``sac_ecc_uncorr[1:0]`` is the number of uncorrectable reads found in the
cycle, counted per packet, commit or eviction read as the interface
specification states.

Ingress build
-------------

The ingress build, ``sk_ingress_top``, uses ``sk_buf``, ``sk_sac``,
``sk_gcm`` and ``sk_evt`` with ``DIRECTION = 1`` and adds the SA table
``sk_lkp`` between the parser and ``sk_sac``. The ingress front editor
(``sk_frm_front_ing``), back editor (``sk_frm_back_ing``) and sequence unit
(``sk_seq_ing``) are modules of their own. Egress units ignore the ingress
fields below and tie their ingress outputs to zero.

.. code-block:: text

   s_axis_pkt -> sk_buf -tap-> sk_frm_parse -> sk_lkp -> sk_sac (+ sk_seq_ing) <-> m_axi
                    |                                      |  jobs
                    v                                      v
              sk_frm_front_ing --text, ICV--> sk_gcm --plain, verdict--> sk_frm_back_ing -> m_axis_pkt
                                                                        |   ^
                                                   commit requests ----+   | verdicts
                                                   (to sk_seq_ing in sk_sac)

Ingress descriptor
~~~~~~~~~~~~~~~~~~

The parser's descriptor carries these fields in addition to the egress ones.
In ingress ``dsc_v6``, ``dsc_hlen``, ``dsc_proto`` and ``dsc_tos`` describe
the outer IP header, ``dsc_sa`` is 0 from the parser and is filled in by
``sk_lkp``, and ``dsc_kind`` is process (ESP), bypass, exception or drop.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``dsc_spi``
     - 32
     - SPI, big-endian integer (parser to ``sk_lkp`` only)
   * - ``dsc_lai``
     - 8
     - local-address index, ``tuser[7:0]`` (parser to ``sk_lkp`` only)
   * - ``dsc_seq_lo``
     - 32
     - sequence number field of the ESP header
   * - ``dsc_iv``
     - 64
     - IV bytes, first wire byte in ``[63:56]``
   * - ``dsc_udp``
     - 1
     - the ESP header follows a UDP header
   * - ``dsc_text_len``
     - 14
     - ciphertext length (input length less headers, IV and ICV)

The parser's output channel is ``frm_dsc_*``. ``sk_lkp`` takes it with
``lkp_dsc_ready`` and drives ``lkp_dsc_*`` with the same fields (without
SPI and LAI) toward the ``frm_dsc_*`` ports of ``sk_sac``, which answers
with ``sac_dsc_ready``. Only process descriptors are looked up. A miss turns
the descriptor into a drop with reason 0x06. ``sk_lkp`` keeps descriptor
order and accepts one descriptor every two cycles.

SA table (``sk_lkp``)
~~~~~~~~~~~~~~~~~~~~~

The table is 1,024 sets by 4 ways of (SPI, LAI, SA index), 52 bits a way, in
one-port RAM behind ``sk_ram_sp``. The 4,096 valid bits are flops cleared by
reset. Commands ``SK_CMD_LKP_INSERT`` and ``SK_CMD_LKP_DELETE`` arrive on
``evt_cmd_valid``, ``lkp_cmd_ready``, ``evt_cmd_op``, ``evt_cmd_sa``,
``evt_cmd_tag``, ``evt_cmd_arg`` (SPI) and ``evt_cmd_lai``, and complete with
the pulse ``lkp_cmd_done``, ``lkp_cmd_done_tag``, ``lkp_cmd_done_status``,
``lkp_cmd_done_op``, ``lkp_cmd_done_sa``. A command's RAM reads and writes
use cycles that lookups leave free. The top routes ops 5 and 6 to
``sk_lkp`` and the others to ``sk_sac``. ``sk_evt`` presents the next
command only after the done pulse of the previous one, so the two never
overlap.

Ingress job
~~~~~~~~~~~

The dispatch job keeps its egress fields with these meanings in ingress:
``job_seq`` is the inferred 64-bit number, ``job_text_len`` the ciphertext
length, ``job_v6``, ``job_hlen`` and ``job_tos`` the outer header's,
``job_udp`` the descriptor's ``dsc_udp``. ``job_pad_len``, ``job_next_hdr``,
``job_dscp_set`` and ``job_tpl`` are unused. It adds:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Receivers
     - Meaning
   * - ``job_iv``
     - 64
     - gcm
     - IV from the packet, the last 8 nonce bytes (egress: ``job_seq``)
   * - ``job_line``
     - 8
     - back
     - cache line, named in the commit request
   * - ``job_nat_adj``
     - 16
     - back
     - RFC 3948 checksum adjustment from context offset 0x00C

Ingress front editor (``sk_frm_front_ing``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

It has the ports of ``sk_frm_front`` and the ICV channel ``frm_icv_valid``,
``gcm_icv_ready``, ``frm_icv[127:0]`` (NIST order), ``frm_icv_cbc`` and
``frm_icv_iv[127:0]``. For a CBC item it skips a 16-byte IV and sends it
with the ICV, and the top steers the ICV channel by ``frm_icv_cbc``. Because
the pool carries one clear beat, the last 8 bytes of a 40-byte IPv6 header
of a CBC item go to the back editor on a channel of their own
(``frm_tail_valid``, ``frm_tail_ready``, ``frm_tail[63:0]``, 16 entries). For a process job it
reads the packet, sends the outer IP header as clear beats in transport mode
(one beat of 20 bytes for IPv4, two beats of 32 and 8 bytes for IPv6, as in
egress), then the ciphertext aligned to byte 0 (``text_len`` bytes), and
sends the 16-byte ICV on the ICV channel. Tunnel mode sends no clear beat.
Bypass and exception items are the packet unchanged, and drops one zero
beat, as in egress.

GCM datapath in ingress
~~~~~~~~~~~~~~~~~~~~~~~

With ``DIRECTION = 1`` the nonce is ``job_salt`` and ``job_iv``, GHASH runs
over the received ciphertext, and the data path emits plaintext. The tag
channel carries ``gcm_tag_ok`` (computed tag equals the ICV) with
``gcm_tag_valid`` and ``frm_tag_ready``, one per process packet, after its
last data beat. Computed tags and received ICVs wait in queues of 16, since
an ICV can arrive after its packet's last text beat. The compare takes one
of each when both are there, XORs the 128 bits, reduces them in a tree of
fixed depth and registers the result, so its latency never depends on the
data.

Ingress back editor (``sk_frm_back_ing``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

It writes each item into its hold buffer, checks the trailer while the text
streams in (the position of the pad-length byte is known from
``job_text_len``), and at the packet's end issues exactly one request per
process packet on the commit channel: a commit when the ICV and the trailer
checks passed, and a release otherwise.

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals
   * - commit request
     - ``frm_cm_valid``, ``seq_cm_ready``, ``frm_cm_commit`` (1 commit, 0
       release only), ``frm_cm_line[7:0]``, ``frm_cm_sa[11:0]``,
       ``frm_cm_seq[63:0]``, ``frm_cm_len[13:0]``
   * - verdict (pulse)
     - ``seq_cv_valid``, ``seq_cv_ok`` (0: replay found at commit), one per
       request in request order

The editor merges the GCM stream and the pool as in egress, with a 64-entry
GCM job queue and a 32-entry CBC job queue (``sk_frm_back_ing_jobs``). The
ICV verdict of a CBC packet is ``cbh_pkt_icv_ok``. The back editor releases
a packet from the hold buffer, rebuilt as the interface specification says,
when its verdict is ok and discards it with one record otherwise. Items are
released in the merged order. Records go out through
``frm_rec_*`` as in egress.

Ingress sequence unit (``sk_seq_ing``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sk_seq_ing`` has the ports of ``sk_seq`` plus ``ctl_sq_seq_lo[31:0]``
(with a packet operation), ``ctl_sq_win[1023:0]`` (with a fill),
``seq_wr_win[1023:0]`` (with a state write), the commit request and verdict
channels above, and the release pulse ``seq_rel_valid``,
``seq_rel_line[7:0]``. It owns the state RAM (256 by 4 ECC words) and the
window RAM (256 by 16 ECC words, 1R1W). A packet operation infers the
number, pre-checks the window and the hard limits and returns the verdict
and ``seq_res_seq`` as in egress. A commit rechecks, sets the bit, moves the
window, counts bytes and packets and raises the soft-lifetime event. Commits
and pre-checks of the same line are forwarded from the stages that have not
yet written the RAMs. ``seq_rel_valid`` names the line of a request once
the request's state write has reached the RAMs, six cycles after the
request for commits and releases alike, and ``sk_sac`` then lowers the
line's packet count. The window size is the parameter ``WIN_SIZE``, 1,024
in both builds. No proof or test instantiates the unit at another size.

Packet operations use the RAM read ports on even cycles and commit-path
requests (commits, releases, scrubs) on odd ones. Every RAM write lands in
acceptance order, and a request sees every request accepted before it,
through forwarding from the stages not yet written. The window RAM holds a
circular bitmap indexed by the number modulo ``WIN_SIZE``, rotated to and
from the host's shift form only at fill and write-back, so a commit clears
a range with a thermometer mask instead of shifting 1,024 bits. A third
RAM (256 by 2 ECC words) holds the soft limits, written by the first packet
operation after a fill and read by commits. A fetched context with
CHECKED_OUT set, a failed snapshot or ``rf_fault`` poisons the line: every
later packet operation returns ``seq_res_fault``, which dispatch turns into
a 0x09 drop and an SA fault, and a snapshot returns ``seq_snap_fail``
without a write. A lost snapshot also raises ``seq_snap_unc`` when its own
state or window read was uncorrectable, and only that flag counts in
``ECC_UNCORRECTABLE``. An uncorrectable word read by a packet operation returns
``seq_res_fault`` with ``seq_res_unc`` for that packet only, and dispatch
decides between a refetch and a fault by the line's dirty flag.

Commits pass through a 4-entry in-order queue until their verdict. A commit
that reads an uncorrectable state or window word is taken back with every
commit behind it, ``seq_cm_unc_valid`` names its line, and the line is
held. ``rf_hold_valid`` from ``sk_sac`` holds a line whose refetch has
started, and takes back its oldest commit without a verdict and every
commit behind it. A held line is released when the refetch's fill passes
stage 2, which writes the fetched state without the CHECKED_OUT check and
write of a first fetch, and the held commits are then made on the new
state. ``rf_fault_valid`` releases the hold instead and poisons the line,
so the held commits return with ``seq_cv_fault`` and the back editor drops
them with reason 0x09. Because the queue is in order, commits of other
lines behind a held one wait as well.

In ingress a state write at fill sets CHECKED_OUT (the egress lease write
path, kind lease), and a snapshot reads the state and the window together
for a 6-beat write-back. A flush snapshot travels down the pipeline as an
eviction snapshot with a flag, and leaves with CHECKED_OUT set and kind
flush. It comes after the command's fence, so every commit of a packet
dispatched before the flush has been written, and the forwarding from the
unwritten stages gives it any commit still in flight.

CBC pool (``sk_cbh``)
--------------------

``sk_cbh`` sits beside ``sk_gcm`` in both builds. It has the port shape of
``sk_gcm``: a key job per packet
(``sac_kj_valid``, ``cbh_kj_ready``, ``job_rk_pair``, ``job_key256``,
``job_hk[511:0]`` with the ipad state in ``[255:0]`` and the opad state
above, ``job_spi``, ``job_seq``, ``job_esn``, ``job_iv``,
``job_text_len``), the front-editor stream with ``clear`` and ``kind``, the
received ICV in ingress, and toward the back editor the packet stream plus
one completion per packet before its first beat (``cbh_pkt_valid``,
``frm_pkt_ready``, ``cbh_pkt_iv``, ``cbh_pkt_icv``, ``cbh_pkt_icv_ok``).
Only processed CBC packets enter it. The 128-bit IV and ICV ports carry
byte 0 in bits 127:120, as in ``sk_gcm``.

A CBC job carries two round keys instead of the whole schedule. The top cuts
``job_rk_pair`` from the dispatch bus ``job_rk``, with the lower-numbered
key in ``[127:0]``. The 1,920-bit bus itself still goes to ``sk_gcm``.

.. list-table::
   :header-rows: 1

   * - Build
     - AES-128
     - AES-256
   * - Egress (cipher)
     - round keys 0 and 1
     - round keys 0 and 1
   * - Ingress (inverse cipher)
     - round keys 9 and 10
     - round keys 13 and 14

AES-128 carries its second round key as well, although the engine could
derive it, because the first round then never waits for a key step.

``sk_cbh_dist`` writes each packet whole into the ring before its job is
handed out, because the ingress ICV arrives at the end of the packet. It
admits a packet when its single key-job register is free and the ring has
room for every beat. It hands jobs round-robin to an engine with a free job
slot, at most four queued per engine, and keeps a 32-entry descriptor queue
in distribution order. ``sk_cbh_ring`` is 2,048 beats (64 KiB) in eight
one-port banks interleaved by beat address. Its write port serves the
engines' results first and the distributor second, and its read port serves
the engines' reads first and the collector second, because with the
opposite priority the engines fell into a convoy. ``sk_cbh_coll`` parks
every completion in a 32 by 257 register file indexed by tag as soon as an
engine offers it, and releases packets in distribution order, completion
first and then the beats, freeing their ring space.

``sk_cbh_eng`` holds two job slots, a 16-entry local buffer, one AES round
unit (``sk_cbh_eng_aes``, encrypt in egress and the straight inverse cipher
in ingress) and one SHA-256 round unit (``sk_cbh_eng_sha``). Each ring beat
is read once into the buffer, and the buffer feeds both units. In egress SHA
consumes the ciphertext that AES writes back. In ingress SHA reads only
entries that AES has loaded, so no ciphertext is overwritten before SHA has
it. AES takes 11 or 15 cycles per block with no idle round. Each slot keeps
its job's key pair, and the block loads it into a 256-bit window. In every
round ``sk_cbh_eng_key`` computes the next round key from the two in the
window, forward in egress and backward in ingress, so the schedule is
rebuilt beside the rounds of every block. The step taken in the final round
is discarded. SHA precomputes
h + K + W a cycle ahead, reduces each path with carry-save adders to one
carry-propagate add, and folds the feed-forward add into round 63, so a
block takes 64 cycles with none idle. The AES of the next job starts while
SHA finishes the current one. The egress IV block is encrypted first.

The HMAC pad states come from ``sk_sac_hmac``, a SHA-256 compressor in the
fill engine (``sk_sac_fill``) that takes 132 cycles per key. A CBC fill
takes 141 cycles from its last read beat to fill done, against 19 (AES-128)
or 23 (AES-256) for GCM, and a GCM fill queued behind a CBC fill waits for
it. In ingress the pool takes the IV with the ICV (``frm_icv_iv``), and
``job_iv`` is unused.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - Engine, 1,500-byte packet (94 text blocks, 26 SHA blocks), AES-128 or
       AES-256, either direction
     - 1,666 cycles per packet in steady state (budget 1,800)
     - ``make test-cbheng``
   * - Pool, eight engines, 1,500-byte packets at full load, AES-256 and
       AES-128, either direction
     - M = 207.9 cycles, Rb = 26.0 Gb/s (target 24 Gb/s)
     - ``make test-cbh``

Synthesis
---------

``make synth`` runs the ASAP7 reference flow on each build. Yosys reads the
RTL through slang with ``SK_SYNTH_MACROS`` defined, so every RAM wrapper
above 4,096 bits maps onto the PDK macros unless its instance keeps it in
flops. The flow is hierarchical. Every
module above about 2,000 NAND2 equivalents is kept and mapped by its own ABC
run, and smaller ones are flattened into their parents. OpenSTA then times
the netlist at the slow corner (WC) with the 2.22 ns clock, 50 ps of
uncertainty and 600 ps input and output budgets on the data ports.

The slang reader elaborates every instance into a module of its own, so
before synthesis ``syn/dedup.py`` merges the modules whose netlists are
identical apart from private names (the AES rounds of ``sk_gcm``, the eight
CBC engines, the SECDED coders and many FIFOs). Each merged module is
mapped once and instantiated where its copies were. ``make -j2 synth`` runs
the two builds side by side, one Yosys process each.

Only data pins are timed before placement. Reset recovery and removal are
not checked, and the paths launched by the reset synchronizer are a false
path, because the reset net is not yet buffered and its slack means nothing
until layout has built the reset tree.

``make synth-report`` prints, for each build, the cells, flops, macros and
area of every unit, the macro count by type, the corner and clock period of
the worst setup path, the setup WNS and TNS, the failing endpoints per unit
and the 20 worst paths with the units they cross. It fails when a report or
one of its sections is missing. ``make synth-unit SYN_UNIT=<module>`` does
the same for one module of the egress file list.

Both builds meet the 450 MHz clock before placement (``make synth``).

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Flops
     - Macros
     - Area (um2)
     - Worst setup slack (ps)
     - Failing endpoints
   * - Egress
     - 1,703,448
     - 207,721
     - 195
     - 349,739
     - +99.5
     - 0
   * - Ingress
     - 1,991,289
     - 239,430
     - 199
     - 400,394
     - +200.7
     - 0

.. list-table::
   :header-rows: 1

   * - Unit
     - Egress cells
     - Egress area (um2)
     - Ingress cells
     - Ingress area (um2)
   * - ``sk_buf``
     - 59,378
     - 29,719
     - 63,721
     - 30,159
   * - ``sk_frm``
     - 170,148
     - 44,953
     - 183,197
     - 36,368
   * - ``sk_lkp``
     - none
     - none
     - 35,248
     - 15,798
   * - ``sk_sac``
     - 498,814
     - 110,145
     - 536,677
     - 117,849
   * - ``sk_seq``
     - 34,340
     - 7,938
     - 143,075
     - 32,451
   * - ``sk_gcm``
     - 362,628
     - 48,416
     - 357,409
     - 48,287
   * - ``sk_cbh``
     - 503,662
     - 89,499
     - 583,932
     - 98,709
   * - ``sk_evt``
     - 51,576
     - 15,769
     - 53,407
     - 15,824
   * - top level
     - 22,902
     - 3,299
     - 34,623
     - 4,949

The worst egress path, 27 cells and +99.5 ps, starts at the GCM plan
pointer of the back editor's merge (``gcm_plan_ptr`` in
``sk_frm_back_merge``), forms the back editor's job readiness, crosses the
top level as ``sac_job_ready``, becomes the job pop and the release of a
dispatched packet in ``sk_sac_dispatch``, and ends at the dispatched counts
of the line table in ``sk_sac_lines``. The pointer is also the read address
of the plan RAM macros, so its first gate carries their pin load. The worst
ingress path, 41 cells and +200.7 ps, starts at the line of a finished fill
(``mem_fd_line`` in ``sk_sac_fill``), reads the refetch flag of that line,
passes the dispatch admission of the fill and ends at the refetch slot
counts of ``sk_sac_refetch`` and at the replay queue. Hold is not repaired
before the clock tree is built, and the worst hold slack of both builds is
-52.3 ps, at register-file macros against an ideal clock.

Before placement the synchronized reset is one unbuffered net to more than
32,000 flops, and its transition is hundreds of nanoseconds. The timing
script makes the paths it launches a false path, but any gate that takes
the reset as a data input passes that transition on to the data path
behind it. The RTL therefore keeps the reset out of data logic. Registers
and arrays that have no reset value (the replay queue of ``sk_sac_park``, the event queue of
``sk_sac_cmd``, the AXI4-Lite address and data registers of ``sk_evt``) are
written in blocks without a reset, and the AXI4-Lite readies, which must be
low in reset, carry the reset only at the port while the held flags and
registers behind them load from the valid and the held flag alone.

Wide RAM ports load their drivers with one macro pin per tile, which the
synthesis mapper does not buffer. The SA cache's write-back buffer holds
four slots and is kept in flops (``FLOPS`` of ``sk_ram_1r1w``), because in
register files it would use 4 of 32 rows while its slot pointer and take
drove 34 address and enable pins in ingress. Other paths are kept short by
construction. The command's installed bit is held
in a flop (``cmd_installed``) rather than read through the 4,096-way map,
and an assertion keeps the two equal. The lease block flag of each dispatch
candidate is read side by side in ``sk_seq``, so the choice among the
candidates comes after the 256-way read. The command follows the tag of its
line in a flop (``cmd_tag_ok``), and ``sk_seq`` and ``sk_seq_ing`` read
their state, window and limit RAMs at stage 1 from registered signals.

The two builds took 49 and 55 minutes from start to timing report side by
side on 8 cores, with test runs beside them, and Yosys at a peak of 3.5 GB (egress) and 3.9 GB
(ingress).

Each unit below also closes in a run of its own (``make synth-unit``),
with the worst register-to-register slack below. These runs were made on
earlier trees of each unit and were not repeated for the present one. The
ingress engine is measured on a copy of the RTL whose ``sk_cbh_eng``
defaults to ``DIRECTION = 1``, with ``SYN_UNIT_LIST=ingress``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Worst register-to-register slack (ps)
   * - ``sk_cbh`` (the pool, eight engines), with 1,920-bit key slots
     - 671,297
     - 607.8
   * - ``sk_cbh`` (the pool, eight engines), with round-key pairs
     - 500,706
     - 576.9
   * - ``sk_cbh_eng`` (one engine, egress and ingress), with 1,920-bit key
       slots
     - 72,948 and 77,357
     - 812.1 and 702.5
   * - ``sk_cbh_eng`` (one engine, egress and ingress), with round-key
       pairs
     - 52,332 and 63,653
     - 874.6 and 713.1
   * - ``sk_gcm`` (egress)
     - 370,273
     - 910.4
   * - ``sk_frm_back`` and ``sk_frm_back_ing``
     - 131,365 and 131,295
     - 375.5, and at least 699
   * - ``sk_frm_front`` and ``sk_frm_front_ing``
     - 28,221 and 23,190
     - at least 988 and 1,020
   * - ``sk_buf``
     - 60,047
     - 878.2
   * - ``sk_lkp``
     - 35,131
     - at least 1,211
   * - ``sk_sac_mem`` with the fill engine and HMAC unit
     - 53,427
     - 859.4
   * - ``sk_seq_ing`` (ingress)
     - 116,527
     - 364.1
   * - ``sk_seq``
     - 33,548
     - 831
   * - ``sk_evt``
     - 55,058
     - 370.8

The ``sk_seq_ing`` run had its write queue in RAM macros, and the shipped
unit keeps it in flops (about 5,300 more), with the same worst path ending
at flops. Paths from a unit's input ports are charged the full 600 ps port
budget in these runs, so the table gives register-to-register slack.

The kept ``sk_gcm_aes`` module holds about 67,000 cells of key-schedule and
stage registers outside its 28 rounds, above the few tens of thousands
each ABC run should get. Every other kept module is below 60,000 cells.

One AES round with the tower-field S-box takes 6,647 cells and 763 um2
(``make synth-unit SYN_UNIT=sk_aes_round``), so
the two keystream lanes of ``sk_gcm`` spend about 21,400 um2 on their 28
rounds. The round is combinational, and its unit run times it between ports
with the 600 ps budgets on both sides. Its longest path through S-box,
MixColumns and key addition is about 1.08 ns, which leaves about 1.09 ns of
the period for the stage registers and the logic around the round.

Layout
------

Each build has far more cells than one layout on the project machines can
take, so ``make pnr`` lays the builds out unit by unit. The units are the
rows of ``syn/pnr/units.tsv``. Together they contain every module of both
builds, and each row gives the parameters that the unit's instance gets in
its build. A row may name units laid out before it, which it then holds as
macros. Their abstracts (``<unit>.lef`` and one Liberty model per corner)
come from the flow's ``generate_abstract`` step, and the synthesis of the
parent keeps them as black boxes. The rows for ``sk_frm_back``,
``sk_frm_back_ing``, ``sk_gcm``, ``sk_cbh``, ``sk_sac_ctl``, ``sk_sac``
and the two tops are built this way, so the logic and wiring between the
units is laid out too.

Every unit uses the one configuration ``syn/pnr/config.mk``, which reads
the synthesis settings of ``syn/config.mk`` (slang reader, macro list,
both corners), synthesizes the unit flat and fills the core to 40%. Every
unit also uses the one SDC ``syn/pnr/constraints.sdc`` with the 2.22 ns
clock and 50 ps of uncertainty for setup and hold. After clock-tree
synthesis the hook ``syn/pnr/post_cts.tcl`` ties the port delays to the
clock tree and repairs setup and hold.

When the flow has finished, OpenSTA checks the routed unit with its
extracted parasitics and propagated clock at the slow (WC) and fast (BC)
corners, and ``syn/pnr/report.py`` fails the unit on any violated setup or
hold endpoint, any DRC violation left by the detailed router, any signal
net without a routed wire, any input without a delay or endpoint without a
check, or a report that cannot be read. ``make pnr`` also fails on a unit
that did not run or is older than its sources, and it runs ``make gls``.

Port budgets
~~~~~~~~~~~~

A path between two units is shared evenly between them. An input has a
maximum delay of 1,110 ps, the half of the period that the sending unit
uses, and an output a maximum delay of 1,110 ps, the half that the
receiving unit uses. The reset is timed like data, because it comes from
the synchronizer flop in the top and its tree is built inside the unit.
Hold takes a minimum delay of 60 ps on every input, for a neighbouring
flop that drives the port directly, and -10 ps on every output, so that
the two ends of a path between units together cover the uncertainty.

A port that carries a port of the build under the same name is timed
against the clock port as in the block constraints. An input of the build
arrives at 600 ps. An output of the build leaves 600 ps before the edge,
or at half the period when another unit also reads it (``s_axis_pkt_tready``
and the ``m_axis_pkt`` valid, keep, last and user), and a unit that reads
such an output takes it at half the period.

Once the clock tree is built, the other ports are timed against the clock
pin of the unit's flop of median slow-corner latency, because the flops of
a neighbouring unit hang on the same balanced tree of the build. Without
this the ports would be launched and captured at the clock port while the
unit's flops sit several hundred picoseconds down its tree, and hold
repair would buffer every input by that much.

Layout results
~~~~~~~~~~~~~~

No unit has passed all of its checks on the present tree. The known
issues of the README list the misses and the units that were not run.
