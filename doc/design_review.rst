Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported faults they could show. A
second review of the plan added DR-13 to DR-18. The Murphi models of
``make model`` added M-1 and M-2. A code review of the egress build added
R-1 to R-5, and a later code review added R-6 to R-10. A review of the
plan that connects the CBC pool to both builds added C-1 to C-7. A code
review of fault handling added F-1, and a review of its fix added F-2 to
F-5. Each row
gives the failing case, its severity, the fix and the test or run that
covers it. A row whose test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-01
     - Ingress. A packet's reference is released at its commit verdict, a miss
       evicts the line and the write-back samples the window before the
       commit's write lands. After a refetch a copy of the packet is accepted.
     - high
     - A packet counts on its line until its commit write has landed, and a
       write-back snapshot waits for commits in flight.
     - ``make model`` (``sa_pipeline``; the variant that releases at the
       verdict reaches "accepted twice"), ``dr01`` (ingress top level) and
       the line-count assertions of the ``sk_seq_ing`` checker
   * - DR-02
     - Transport mode loses the stripped IP header, and tunnel mode loses the
       inner DSCP and ECN.
     - high
     - The header travels as one clear beat past the crypto path, and DSCP and
       ECN travel in the descriptor.
     - ``dr02`` (egress). Ingress part not written yet.
   * - DR-03
     - Ingress CBC writes plaintext in place before SHA reads it, so every
       packet longer than one SHA block fails its ICV.
     - high
     - Each engine reads every ring beat once into a local buffer that feeds
       AES and SHA.
     - ``test-cbh`` (ingress pool at full load with 1,500-byte packets, every
       ICV checked) and ``test-cbheng`` (ingress engine, 1 to 576 blocks
       under output backpressure). The pool is not yet connected at the top
       level.
   * - DR-04
     - IPv6 with UDP encapsulation is sent with a zero UDP checksum.
     - medium
     - The checksum is computed over ESP header, IV, ciphertext and ICV, and
       such packets wait in the hold buffer until the end is known.
     - ``dr04`` and ``esp_check.py``
   * - DR-05
     - The 256-bit parameter word cannot hold the limits, SPI, salt and flags,
       and a 128-bit descriptor cannot hold the dispatch fields.
     - low
     - 384-bit parameter word and a wider descriptor.
     - ``make elab`` and ``dr05``
   * - DR-06
     - Invalidate waits for zero references while the SA's new packets park
       and take references, so both wait forever.
     - high
     - Separate dispatched and parked counts. Invalidate waits only for
       dispatched packets, and the parked list moves to a fill after the
       write-back's B.
     - ``dr06`` (egress and ingress top level: invalidate under sustained
       traffic of the same SA) and ``test-sac`` (invalidate with packets
       parked and in flight). The CBC-pool variant waits for the pool to be
       connected.
   * - DR-07
     - Flush and eviction write-backs of one SA on different AWIDs land in the
       wrong order, and the next fetch reuses numbers.
     - high
     - One AWID for every write. A fetch waits for the B of every write of its
       SA.
     - ``dr07`` and ``dr07_flush`` (flushes, evictions and re-misses of one
       SA against a memory that reorders across IDs and delays B),
       ``remiss_wb`` and ``make model`` (``sa_messages``)
   * - DR-08
     - After SLVERR on a write-back the SA is reinstalled with a stale number,
       and the faulted line is written over the new context.
     - high
     - Sequence lease with a checked-out flag. Faulted lines are discarded
       without a write-back. Install drops a cached copy without a write-back.
     - ``axi_err`` (SLVERR on a fetch and a lease write, DECERR on an
       eviction write-back, then install and traffic), ``dr08`` (SLVERR on a
       write-back and a double-bit error on a dirty line, each followed by
       install and traffic, with unique numbers and the new context kept),
       ``rf_err``, ``test-sac`` (renew_error, uninstall, ecc) and
       ``make model``
   * - DR-09
     - Ingress. An uncorrectable error on a clean line refetches it while
       commits are in flight, and the refetch overwrites their window bits.
     - high
     - Refetch in place. Commits wait at the back editor until the refetch has
       written the sequence state.
     - ``dr09`` (ingress top level: double-bit error on a clean line with
       packets in flight, then replays of them must drop), ``ecc_clean``
       (both builds, with the resume time), ``test-seqing`` (refetch,
       commit_unc, hold_other) and ``test-sac``
   * - DR-10
     - SA table valid bits and per-SA counters are never reset, so the first
       packet can match a random entry.
     - medium
     - Valid bits in flops cleared by reset. A counter sweep holds the input.
     - ``test-lkp`` (lookup and insert in the first cycles after reset) and
       ``test-evt`` (per-SA counter read across the sweep and in the first
       cycles after READY)
   * - DR-11
     - An unplanned reset loses an egress SA's cached number, and the next
       fetch reuses numbers.
     - high
     - The lease. Reset clears the installed map. Ingress SAs must be rekeyed
       after an unplanned reset.
     - ``dr11`` and ``make model`` (reset with torn writes)
   * - DR-12
     - The CBC budget missed the IV block, and a parked 1,500-byte packet needs
       7 pages.
     - low
     - Budget text corrected.
     - ``test-cbh`` measures the pool at 1,500 bytes (M = 207.9 cycles,
       26.0 Gb/s) and ``test-cbheng`` one engine (1,666 cycles per packet,
       egress with the IV block). ``perf_miss`` parks 1,500-byte tunnel
       packets behind misses without running out of pages, but no test
       counts the pages of one packet.
   * - DR-13
     - A flush issued while a lease renewal is in flight writes the old lease
       after the new one. After a reset the fetch restarts below numbers
       already sent, so GCM nonces repeat.
     - high
     - A flush waits for the SA's lease write response, and every state write
       carries data sampled in issue order.
     - ``make model`` (``sa_messages``; without the wait the invariant fails).
       Flush is not built yet.
   * - DR-14
     - An ingress SA faulted on a dirty line is reinstalled and fetched with
       its old window, so captured packets are accepted again.
     - high
     - Ingress sets the checked-out flag before the first commit. A normal
       fetch that finds it set faults the SA until new keys are installed.
     - ``test-seqing`` (a fetch that finds CHECKED_OUT set poisons the line)
       and the ingress ``sa_checks`` test
   * - DR-15
     - A scrub write of a window word, sampled before a commit, lands after it
       and clears the committed bit.
     - high
     - Scrubs are read-modify-write operations in the commit pipeline.
     - ``make model`` (``sa_pipeline`` models scrubs in the commit pipeline).
       RTL test not written yet (ingress not built).
   * - DR-16
     - Ingress GCM takes the sequence number as its IV, so peers that choose
       other IVs fail every ICV.
     - high
     - Ingress builds the nonce from the IV carried in the packet.
     - ``gen_ingress.py`` uses IVs unrelated to the number, and the ingress
       ``cases`` test runs its packets. ``test-fronting`` uses random IVs.
   * - DR-17
     - UDP-encapsulated transport packets that crossed a NAT are delivered with
       a wrong TCP checksum.
     - medium
     - A checksum adjustment in the ingress context, applied at release.
     - ``test-backing`` (adjustment at every payload length from 0 to 25)
   * - DR-18
     - A reset abandons an AXI write burst that the interconnect still
       expects to finish.
     - high
     - The block is used behind an AXI isolation bridge that completes open
       bursts and drops old responses. The testbench memory includes it.
     - ``dr11`` with the memory model running through the reset, and
       ``make model`` (torn writes at reset)
   * - M-1
     - An egress line evicted with no packet sent is clean, so it is dropped
       without a write-back. Host memory keeps the checked-out flag from the
       lease write, and every refetch skips 65,536 numbers.
     - medium
     - An egress line is dirty from its lease write on, so every eviction
       writes the exact number and clears the flag.
     - ``make model`` (``sa_messages``). ``dr07`` and ``test-sac`` (evict)
       check contiguous numbers across refills. A directed eviction with no
       packet sent since the fetch is not written yet.
   * - M-2
     - A lease response returns for a line that was evicted and refilled for
       another SA, and updates the wrong lease.
     - medium
     - A line with a lease write in flight is never a victim.
     - ``make model`` (``sa_messages`` flags an unexpected lease response)
       and the victim assertion of the ``sk_sac_ctl`` checker
   * - R-1
     - The RAM simulation models hold read data until the next read, while
       the macros leave it undefined after an idle cycle or a write. A unit
       that samples read data late passes in simulation and fails on silicon.
     - high
     - The models drive random data on every cycle but the one after a read,
       after a same-port write and on a read-write collision. No unit relied on
       held read data, so no unit changed. The ``sk_bank_ram`` output
       register now loads every cycle.
     - ``test-common`` (``tb_ram_read`` fails on the old models) and every
       unit and top-level test, which now run with the new models
   * - R-2
     - An install or uninstall drops ``sac_dsc_ready`` for every descriptor
       while it waits, so one command stalls the whole datapath.
     - high
     - Only packets of the SA under command park on its line, without
       counting toward the command's wait. Uninstall clears the installed
       bit at once, so later packets drop with reason 0x08.
     - ``cmd_traffic`` (32 commands during 1,500-byte traffic of 64 SAs; it
       fails on the old code at 84.9 Gb/s during the bursts) and
       ``test-sac``
   * - R-3
     - When the 8-entry SA-fault event queue of ``sk_sac`` is full, a new
       fault event is neither queued nor counted in ``EVT_LOST``.
     - medium
     - Every event that cannot be queued is counted in ``EVT_LOST`` and sets
       ``IRQ_STATUS.OVERFLOW``. The fault state of the SA is kept.
     - ``test-sac`` (32 faults in one burst) and ``fault_burst`` at the top
       level. ``fault_burst`` also passes on the old code, because the
       queue drains faster than the memory returns errors, so only the unit
       test shows the loss.
   * - R-4
     - ``tkeep`` violations, the 9,216-byte limit, sequence overflow at
       2^32 - 1 and 2^64 - 1, ordinal wrap and output backpressure had no
       top-level test.
     - medium
     - Tests added. No RTL fault was found by them.
     - ``limits``, ``seq_top``, ``ordinal_wrap`` and ``backpressure``
   * - R-5
     - ``sk_sac_ctl`` was 956 lines mixing lookup, park and replay, and the
       command path.
     - low
     - Split into ``sk_sac_lookup``, ``sk_sac_park`` and ``sk_sac_cmd``
       beside the line table in ``sk_sac_ctl``. The pseudo-LRU update is
       the module ``sk_sac_plru``.
     - The existing ``test-sac`` and top-level tests, unchanged, before and
       after the split
   * - R-6
     - A command completes before the packets it waits for have their
       dispositions. With both outputs held, an install of a cached egress
       GCM SA completed about 440 cycles after it started while the SA's
       earlier packets were still in the hold buffer, because a GCM job
       releases its line when it leaves dispatch. In ingress a command
       waited for commits, not deliveries.
     - medium
     - The back editors report each job's disposition, in dispatch order
       per path (``sk_frm_back_disp``). An install, invalidate or uninstall
       copies the count of jobs taken per path once its line has settled,
       and acts and completes only when the dispositions reach that copy.
       The GCM line release stays at dispatch, so eviction waits no longer.
     - ``install_held`` (egress, now passing), ``cmd_fence`` (both builds,
       GCM and CBC SAs, outputs held for 10,000 cycles), ``cbc_inval``, and
       the fence and disposition assertions of the ``sk_sac_cmd`` and
       ``sk_frm_back_disp`` checkers
   * - R-7
     - Uncorrectable errors on clean lines of three SAs at once. Only two
       refetch slots exist, so the third SA faults and its packets drop,
       although its line could have been fetched again.
     - high
     - 13 refetch slots, 8 of which can read at once through the fill
       slots. A refetch that finds no fill slot waits for one with its
       packets parked. Dispatch reads contexts freely while 5 slots are
       free, one at a time while 2 are free, and not at all below that, so
       every error on a clean line finds a slot. A commit-time error waits
       for a slot instead of faulting.
     - ``test-sac`` (``refetch_many``, ten refetches against a 500-cycle
       memory, of which ten ran at once) and ``ecc_six`` in both builds
   * - R-8
     - Ingress. A flush answered status 0x01, so you could not save an
       SA's window, ESN high half and counts to host memory without
       evicting the line, and a planned reset lost every window still in
       the cache.
     - medium
     - Flush is built in ingress. It waits for the command fence of R-6,
       so every commit of a packet dispatched before it is written, then
       writes the state and the window with CHECKED_OUT set without
       stopping the line, and completes after the B response. A flush of
       a faulted SA completes with status 0x04 in both builds, cached or
       not.
     - ``flush_traffic``, ``flush_race`` and ``flush_fault`` (ingress,
       against the model's host image), ``regs`` and ``cmd_full``
       (ingress), and ``test-seqing`` (flush snapshots beside eviction
       snapshots with the write queue full)
   * - R-9
     - Five SAs of one set miss at once against a 500-cycle memory. The
       fifth finds every way filling, and the lookup stalls every SA behind
       it for a whole fill, so cached SAs of other sets drop far below
       90 Gb/s.
     - high
     - A wait queue of 8 descriptors in the lookup. A miss with no free way
       waits there and the lookup goes on. Later packets of a waiting SA,
       and later misses in a waiting set, queue behind it, so order within
       an SA is kept. The lookup stalls only while the queue is full.
     - ``test-sac`` (``set_wait``, including a full queue) and ``set_wait``
       in both builds
   * - R-10
     - Every CBC job carried the 1,920-bit round-key schedule from dispatch
       through the distributor, and each engine held two copies, so the
       egress pool had 671,297 cells (``make synth-unit SYN_UNIT=sk_cbh``).
     - low
     - A job carries two round keys (256 bits), cut from the schedule at
       the top, and each engine expands the schedule one step per AES round,
       forward in egress and backward in ingress. The figures after the
       change are in "Synthesis" of the architecture document.
     - ``test-cbheng`` and ``test-cbh`` (AES-128 and AES-256 in both
       directions, cycles per packet and pool rate unchanged), the CBC
       top-level runs and ``make synth-unit``
   * - C-1
     - The back editor grants the pool because its CBC job queue is not
       empty, and waits for a completion. The CBC packet sits in the front
       editor behind a 9,216-byte GCM packet that the back editor never
       reads, so both streams stop.
     - high
     - The merge grants a stream only when its first beat or its completion
       is present, and pops the job at the grant.
     - ``test-back`` (both streams saturated, CBC queue full,
       backpressure), ``test-backing`` (CBC items among GCM items),
       ``cbc_mixed`` in both builds, and the merge assertions of the
       back-editor checkers
   * - C-2
     - Egress. The dispatched count of a line is lowered at dispatch, so an
       invalidate of a CBC SA completes while its packets are still in the
       pool.
     - medium
     - A CBC job keeps its line counted until its packet's last beat has
       left ``m_axis_pkt``, when the back editor pulses ``frm_rel_valid``
       with the line.
     - ``test-sac`` (CBC jobs released by the testbench after a random
       delay), ``test-back`` (each release one cycle after its pool
       packet's last beat, in order), and ``cbc_inval`` (egress), which
       expects every earlier packet of the SA out before the done event.
       GCM packets still release their line at dispatch, and R-6 covers
       the command's wait for them
   * - C-3
     - Egress. The IPv6 UDP checksum summed an 8-byte IV and a tag that
       arrives after the data, which is wrong for a CBC packet.
     - medium
     - The checksum sums the 16-byte IV and the ICV of the pool completion.
     - ``cbc`` (egress, IPv6 outer with UDP, every output checked by
       ``esp_check.py``)
   * - C-4
     - Ingress. A short CBC packet of an SA at its hard limit ran the
       sequence operation before its length was checked, so it raised a
       hard-expiry event and made a clean line dirty.
     - low
     - The length check is made in dispatch stage 3 and skips the sequence
       operation.
     - ``test-sac`` (ingress CBC length drops). No top-level test combines
       a short packet with a hard limit.
   * - C-5
     - Egress. A 9,216-byte tunnel packet pads to 9,232 text bytes (577
       blocks), beyond the range the engine and pool were tested with.
     - low
     - None needed in the RTL. The checker limits are 9,232 bytes and 577
       blocks.
     - ``test-cbheng`` (577 blocks) and ``cbc`` (egress, 9,216-byte input)
   * - C-6
     - The specification still listed the cipher check and reason 0x13, and
       promised bypass packets input order with the packets around them.
     - low
     - 0x13 is reserved. The CBC length check takes the place of the cipher
       check, and bypass packets keep input order among themselves.
     - Specification only
   * - C-7
     - With CBC traffic above the pool's rate, the front editor waits at the
       next CBC packet and GCM packets behind it slow down too.
     - low
     - None. The specification states it ("CBC ordering").
     - ``cbc_dr03`` (ingress, pool fully loaded). No test measures the GCM
       rate beside a CBC overload.
   * - F-1
     - A flush write of a cached SA is answered with an error. The SA
       faults, but only a lease write error marked its line bad, so the
       line later writes the exact number with CHECKED_OUT clear at
       eviction, uninstall or invalidate, and packets already past lookup
       ask for renewals that are written. The next fetch then starts below
       the lease, and a write-back can overwrite a context the host wrote
       after the fault event.
     - high
     - Every fault source drives one fault bus, which faults the SA in
       ``sk_sac_cmd`` and marks the line that holds the SA bad in
       ``sk_sac_lines``. Writes already queued when the SA faults are
       discarded in ``sk_sac_mem`` by a sticky cancel bit per write slot and
       reported in order as failed writes that are not new faults.
     - ``wb_fault`` (83 to 86), ``flush_renew`` (87 to 89) and ``faultsrc``
       (90 to 95) in egress, ``wbfault`` (76 to 79) in ingress, the
       write-after-fault check of every top-level run, ``test-sac``
       (``flush_fail_evict``, ``flush_fail_uninstall``,
       ``flush_fail_invalidate``, ``flush_fail_renew``,
       ``queued_write_cancel``, ``snap_unc_evict``, ``flush_fail_evict_ing``,
       ``flush_fail_uninstall_ing``) and ``test-sacmem`` (discarded writes
       under random response timing)
   * - F-2
     - Planned fix of F-1. A fault marks the line its source names. A failed
       eviction write of SA a names the old line, now held by another SA,
       while a fetch of a into a new line is already waiting for that
       write. The fetch completes and its lease write is raised after the
       failing B.
     - high
     - The fault marks the line found by the SA's set and tag, and the
       lookup takes the fault bus for the descriptor it is deciding.
     - ``faultsrc`` (refused eviction write-back with packets waiting on
       the fetch, seed 93)
   * - F-3
     - Planned fix of F-1. With BREADY held low while the head slot is cancelled, a
       B response taken in the cycle after another one is matched to the
       slot behind the head, so responses shift by one slot.
     - high
     - The slot of a B response is the head plus one when a response was
       taken in the previous cycle, and BREADY is low only while that slot
       is cancelled.
     - ``test-sacmem`` and the retire assertions of the ``sk_sac_mem``
       checker in every run
   * - F-4
     - Planned fix of F-1. A write taken in the cycle of the failing B response, or
       in the next one, is not yet in a slot when the response arrives and
       reaches the fault bus two cycles later, so its address is loaded.
       A registered read of the bad-line flag opens the same hole.
     - high
     - The take checks the failing B of this and the previous cycle, the
       fault bus and an unregistered read of the line's flags, and no
       address is loaded in a cycle with a fault or a failing B response.
     - ``test-sac`` (``queued_write_cancel``) and the address assertions of
       the ``sk_sac_mem`` checker
   * - F-5
     - Planned fix of F-1. A fault in the cycle that allocates its old line to
       another SA marks the new SA's line bad, so that SA's packets drop
       without a fault of their own.
     - medium
     - The line is matched against the tag it holds from the next cycle on.
     - The line-marking assertion of the ``sk_sac_ctl`` checker. No
       directed test times a fault to an allocation.
   * - R-11
     - Pipelined dispatch plan. The walker ends a line at the take of its
       last parked descriptor, while the list flag clears only in stage B.
       A packet of the SA looked up in the cycle after the take parks behind
       the taken descriptor and is never replayed, so the SA stops.
     - high
     - The lookup sees takes of its line in stages A and B by compare, or
       the walker decides the end of a line in stage B.
     - Not written yet. A top-level run whose packets of a missing SA keep
       arriving one every two cycles while its parked packets replay.
   * - R-12
     - Pipelined dispatch plan. The walker's next handle is read with the
       descriptor. A park onto that descriptor lands before a take that a
       finished fill has delayed, and the walker steps to the stale handle,
       so the parked packet is lost and another descriptor is replayed.
     - high
     - Link writes to the walker's current handle load the next-handle
       register.
     - Not written yet. The run of R-11 against a memory that finishes
       other fills during the replay.
   * - R-13
     - Pipelined dispatch plan. Parked counts, heads and tails sit in arrays
       with one write port, and a lookup park and a stage B take write them
       in the same cycle, so one update is lost.
     - high
     - Parked counts in flops with an update port per writer, and heads and
       tails written by the lookup and stage B in opposite cycles with
       forwarding.
     - Not written yet. A unit test of the line table with parks and takes
       in every phase.
   * - R-14
     - Pipelined dispatch plan. Lookup results of a line behind the head of
       the queue are not marked at a refetch start. When credits hold them
       past the refetch fill, packets parked during the refetch are replayed
       first and take earlier sequence numbers.
     - high
     - Every queued lookup result of the line is marked at the start, or
       the line is handed to the walker only when none is queued.
     - Not written yet. ``ecc_clean`` with ``m_axis_pkt`` held across the
       refetch.
   * - R-15
     - Pipelined dispatch plan. An install that starts while a take of its
       line is between stages A and B keeps one descriptor too many, so a
       packet looked up after the install is processed with the old copy.
     - high
     - The kept count is the parked count less the takes of the line in
       stages A and B.
     - Not written yet. ``install_park`` with the install timed across the
       replay of the parked packets.
   * - R-16
     - Pipelined dispatch plan. Write responses can end four lease writes in
       consecutive cycles, so the 4-entry replay queue fills, and a lease
       done pulse that finds it full is lost.
     - low
     - A push is taken in a cycle that drains an entry, or the queue has 8
       entries.
     - Not written yet. A memory model that returns held write responses
       back to back.

R-11 to R-16 come from a review of a plan that makes SA cache dispatch a
registered pipeline. In that plan the per-line flags of each candidate are
read into registers one cycle before admission (stage C), a request is
admitted in stage A, and the counts and park lists of its line are updated
in stage B. The pipeline is not in the RTL, which meets its clock without
it, so these rows apply to the plan only, and their fixes are to be built
with it if it is ever needed.
