# Skive-IPsec

Skive-IPsec is an inline IPsec ESP engine (RFC 4303) for one direction of a
100 Gb/s SmartNIC port, written in Verilog-2005. It ships as two builds from
one set of units. The egress build, `sk_egress_top`, takes IP packets tagged
with a 12-bit SA index and sends them out as ESP packets. The ingress build,
`sk_ingress_top`, finds the SA of each received ESP packet by its SPI and
local-address index, checks the ICV and the anti-replay window and delivers
the inner packet. Both use AES-GCM-128 or AES-GCM-256 (RFC 4106) on a
256-bit AXI4-Stream, or AES-CBC with HMAC-SHA-256-128 (RFC 3602, RFC 4868)
on a slower pool of eight engines, in tunnel or transport mode, over IPv4 or
IPv6, with optional UDP encapsulation (RFC 3948). Security association contexts live in
host memory and are cached on chip.

```
                 +---------+  descriptors  +--------+   +------------------+
 s_axis_pkt ---->| sk_buf  |-tap-> sk_frm ->| sk_lkp |-->| sk_sac + sk_seq  |<--> m_axi
                 | 64 KiB  |       parser   |ingress |   | 256-line cache,  |     (contexts)
                 +---------+                +--------+   | fill, lease, ECC |
                      |                                  +------------------+
                      | packet by handle                   | jobs      ^ commits
                      v                                    v           | (ingress)
                 +-----------+   text    +---------+   +-----------------+
                 | sk_frm    |---------->| sk_gcm  |-->| sk_frm back     |--> m_axis_pkt
                 | front     |  (+ ICV)  | AES-CTR |   | editor, 32 KiB  |
                 | editor    |--+        | GHASH   | +>| hold buffer,    |--> m_axis_rec
                 +-----------+  | CBC    +---------+ | | merge of both   |
                                |   +----------------+ | | streams         |
                                +-->| sk_cbh: 64 KiB |-+ +-----------------+
                                    | ring, 8 CBC/   |
                                    | HMAC engines   |
                                    +----------------+

 s_axil <--> sk_evt: registers, counters, command queue, event queue, records, irq
```

## Features

- AES-GCM-128 and AES-GCM-256 with two AES blocks and two GHASH blocks per
  cycle. Egress uses the sequence number as the IV. Ingress takes the IV
  from the packet and compares the tag over all 128 bits in a fixed time.
- Tunnel and transport mode, IPv4 and IPv6 inside and outside, UDP
  encapsulation with a computed UDP checksum over IPv6 in egress and the
  NAT checksum adjustment in ingress. RFC 6040 ECN handling at ingress.
- 4,096 SAs per direction behind a 256-line, 4-way cache with 8 fills and 4
  write-backs outstanding. Packets of a missing SA wait while other SAs
  pass, and commands hold up only the packets of their own SA.
- Egress: a sequence lease in host memory, so no sequence number is sent
  twice across evictions, faults and resets. 32-bit and 64-bit (ESN)
  numbering with overflow as a hard expiry.
- Ingress: a 1,024-set, 4-way SA table with hitless insert and delete, a
  1,024-packet anti-replay window with ESN inference (RFC 4303 Appendix A),
  a pre-check before decryption and a commit after the ICV and trailer
  checks, pad, next-header, inner-length and dummy-packet checks. A packet
  leaves only after its commit.
- Soft and hard byte and packet lifetimes in both builds.
- SECDED on every word of the context, sequence-state and window RAMs. A
  corrected error is counted and scrubbed. An uncorrectable error on a
  clean line refetches the line in place and replays its packets in order,
  and commits in flight on the line wait for the refetched state. An
  uncorrectable error on a dirty line, or an AXI error, faults the SA, and
  no write of a faulted SA is issued until it is installed again.
- Exactly one delivery, exception or drop record per input packet.
  Fragments, IPv4 options and IPv6 extension headers go to the exception
  stream. Ingress non-ESP traffic passes as bypass.
- Install, uninstall, invalidate and flush commands, SA
  table commands in ingress, an event queue, per-reason, per-port and
  per-SA counters and an interrupt.
- AES-CBC with HMAC-SHA-256-128 in both builds: a pool (`sk_cbh`) of a
  64 KiB ring and eight serial engines, each with one AES round and one
  SHA-256 round per cycle, beside the GCM datapath. The fill engine computes
  the HMAC pad states. Egress IVs are AES of the sequence number and SPI.
  The back editor merges the pool's packets with the GCM stream at packet
  boundaries, so other SAs pass a CBC packet while each SA keeps its order.

The ports, the context layout in host memory, the records and the
registers are specified in `doc/interface.rst`. The unit connections are in
`doc/architecture.rst`, and the review cases and their tests are in
`doc/design_review.rst`. Software can use the register header
`include/sk_ipsec_regs.h`.

## Building and testing

You need Verilator 5.052, slang, Yosys, SymbiYosys with Yices, eqy, a C++
compiler, ccache, the OpenSSL development headers and Python 3. The test
command is:

    make venv && make -k -j$(nproc) lint test elab coverage formal mutants

`make venv` installs scapy and cryptography into `build/venv` for the Python
checks. Because every step runs in one make, each top-level testbench is
built once and its runs serve both `make test` and `make coverage`, and the
planted-fault copies fill the cores that the other steps leave idle. `-k`
lets every step finish and report after a failure. When ccache is installed,
Verilator's C++ compiles are cached in `build/ccache`, so a planted-fault
copy recompiles only the files that its fault changes.

CI runs `.ci/run` on a fresh clone. It installs the Debian packages, runs
the test command and ends with a line `ci: N passed, N failed` over its
seven steps (Verilator lint, slang lint, test, elab, coverage, formal and
mutants). It exits non-zero when any step fails. CI must finish within 120
minutes on a machine that may have only 2 cores, and the job counts follow
`nproc`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds. Waivers, each with its reason, are in `rtl/lint/waivers.vlt`. |
| `make test` | Unit tests (including the CBC engine, the CBC pool and the HMAC pad-state unit), the reference-model self-tests and the egress and ingress top-level regressions, all self-checking on fixed seeds. The RAM models return random data whenever the macros leave read data undefined. The top-level testbenches are built with coverage, and each run keeps its data file. |
| `make elab` | Yosys elaboration of both builds, rejecting latches, combinational loops and undriven or multiply driven nets. |
| `make coverage` | Line and branch coverage of the RTL from every top-level run of both builds that is not a known failure, per unit and in total against 90%, with the exclusions of `dv/coverage/exclusions.tsv` (each with its reason) and the cover points of `dv/coverage/cover_points.tsv`. It fails on a figure below 90%, on a missed cover point that `dv/coverage/cover_missed.tsv` does not list with its reason, and on a listed point that is hit. |
| `make formal` | SymbiYosys proofs of `dv/formal` at small sizes (FIFO order and loss, page ownership, command order, SA table contents and lookups, CBC collector order). |
| `make model` | The two Murphi models, checked with rumur (outside CI). |
| `make mutants` | Planted-fault runs from `dv/mutants/mutants.tsv`, one make job per row, each on a copy of the RTL against the smallest test that catches it. The rows are deliberate test bugs. A survivor passes only with an eqy proof in `dv/mutants` or a written waiver (at most two). |
| `make synth` | Yosys and OpenSTA on ASAP7 at 450 MHz, slow corner (outside CI). `make -j2 synth` runs the two builds side by side. `make synth-report` prints cells per unit, slack and the 20 worst paths, and `make synth-unit SYN_UNIT=<module>` does the same for one module. |
| `make gls` | Gate-level simulation in Icarus of each synthesized netlist (outside CI): reset from X with every control output known, then one traffic test checked by `esp_check.py` (egress) or the fixed ingress cases. `make gls-rtl` runs the same testbench on the RTL. See `dv/gls/README.rst`. |
| `make pnr` | Layout of both builds unit by unit through the ASAP7 reference flow (outside CI), then `make gls`. Every unit of `syn/pnr/units.tsv` goes through synthesis, floorplan, placement, clock-tree synthesis, routing and the final report with the one configuration `syn/pnr/config.mk` and the one SDC `syn/pnr/constraints.sdc`. A parent row keeps the units laid out before it as macros through their abstracts. Each unit must have every net routed, no DRC violation after detailed routing and no negative setup or hold slack at the slow (WC) and fast (BC) corners, and `make pnr` fails on any unit that misses, did not run or is older than its sources. `make pnr-unit PNR_UNIT=<build>/<unit>` lays out one unit and the units below it, and `make pnr-report` prints the results. |

## Measured results

Throughput is Rb = 8N·F/M at F = 450 MHz, where M is the number of cycles
per packet from the first to the last beat of a stream, at `m_axis_pkt` in
egress and at `s_axis_pkt` in ingress. The traffic is AES-GCM-256, IPv6
tunnel mode, 64 cached SAs, 128-packet streams and no backpressure.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Egress, N = 1,500 bytes | at least 100 Gb/s | 108.0 Gb/s (M = 50.00) | `make test` (`perf`) |
| Egress, N = 240 bytes | at least 80 Gb/s | 86.4 Gb/s (M = 10.00) | `make test` (`perf`) |
| Egress, N = 64 bytes | M at most 5 | M = 5.00 (46.1 Gb/s) | `make test` (`perf`) |
| Egress, N = 1,500 bytes, 10% misses, 500-cycle memory | at least 90 Gb/s for cached SAs | 97.4 Gb/s (M = 55.44) | `make test` (`perf_miss`) |
| Egress, N = 1,500 bytes, 32 commands during traffic | at least 100 Gb/s for SAs not under command | 108.0 Gb/s during each burst (M = 50.00) | `make test` (`cmd_traffic`) |
| Ingress, N = 1,500 bytes | at least 100 Gb/s | 108.0 Gb/s (M = 50.00) | `make test` (`perf`, ingress) |
| Ingress, N = 240 bytes | at least 80 Gb/s | 86.4 Gb/s (M = 10.00) | `make test` (`perf`, ingress) |
| Ingress, N = 64 bytes | M at most 5 | M = 5.00 (46.1 Gb/s) | `make test` (`perf`, ingress) |
| Ingress, N = 1,500 bytes, 10% misses, 500-cycle memory | at least 90 Gb/s for cached SAs | 97.4 Gb/s (M = 55.43), the most this traffic allows at the input | `make test` (`perf_miss`, ingress) |
| Egress resume after an uncorrectable error on a clean line | at most the fill latency plus 64 cycles | 540 cycles, against a fill latency of 1,056 | `make test` (`ecc_clean`) |
| Ingress resume after an uncorrectable error on a clean line | at most the fill latency plus 64 cycles | 547 cycles, against a fill latency of 1,059 | `make test` (`ecc_clean`, ingress) |
| Egress resume after uncorrectable errors on six clean lines within 20 cycles | each at most its fill latency plus 64 cycles | 540 to 707 cycles, against fill latencies of 1,056 to 1,576 | `make test` (`ecc_six`) |
| Egress, N = 1,500 bytes, cached SAs while 5 uncached SAs of one set miss, 500-cycle memory | at least 90 Gb/s | 108.5 Gb/s (M = 49.76) | `make test` (`set_wait`) |
| Ingress resume after uncorrectable errors on six clean lines within 20 cycles | each at most its fill latency plus 64 cycles | 547 to 665 cycles, against fill latencies of 1,060 to 1,521 | `make test` (`ecc_six`, ingress) |
| Ingress, N = 1,500 bytes, cached SAs while 5 uncached SAs of one set miss, 500-cycle memory | at least 90 Gb/s | 107.9 Gb/s (M = 50.06) | `make test` (`set_wait`, ingress) |
| Egress CBC, N = 1,500 bytes, AES-256 | at least 24 Gb/s | 26.6 Gb/s (M = 202.93) | `make test` (`cbc_perf`) |
| Egress CBC, N = 1,500 bytes, AES-128 | reported | 26.6 Gb/s (M = 203.04) | `make test` (`cbc_perf`) |
| Ingress CBC, N = 1,500 bytes, AES-256 | at least 24 Gb/s | 27.0 Gb/s (M = 200.3) | `make test` (`cbc_perf`, ingress) |
| Ingress CBC, N = 1,500 bytes, AES-128 | reported | 26.9 Gb/s (M = 200.5) | `make test` (`cbc_perf`, ingress) |
| CBC pool alone, N = 1,500 bytes, AES-256 and AES-128, either direction | at least 24 Gb/s | 26.0 Gb/s (M = 207.9) | `make test` (`test-cbh`) |
| CBC engine alone, N = 1,500 bytes | at most 1,800 cycles per packet | 1,666 cycles | `make test` (`test-cbheng`) |
| Egress, N = 1,500 bytes, one CBC packet in two | CBC at least 24 Gb/s, GCM reported | CBC 27.3 Gb/s (M = 197.73), GCM 25.9 Gb/s (M = 208.35) | `make test` (`cbc_overload`) |
| Egress, N = 1,500 bytes, one CBC packet in three | CBC at least 24 Gb/s, GCM reported | CBC 26.7 Gb/s (M = 202.38), GCM 55.3 Gb/s (M = 97.72) | `make test` (`cbc_overload`) |
| Ingress, N = 1,500 bytes, one CBC packet in three | CBC at least 24 Gb/s, GCM reported | CBC 25.7 Gb/s (M = 210.3), GCM 52.0 Gb/s (M = 103.8) | `make test` (`cbc_overload`, ingress) |
| Line coverage of the RTL, both builds | at least 90% | 99.0% (2,299 of 2,322 line points) | `make coverage` |
| Branch coverage of the RTL, both builds | at least 90% | 98.8% (1,790 of 1,812) | `make coverage` |
| Cover points of the test plan | every one hit | 148 of 154 hit, the other 6 listed with reasons in `dv/coverage/cover_missed.tsv` | `make coverage` |
| Proofs | every one passes | 8 of 8, all unbounded | `make formal` |
| Proof of the replay commit (a sequence number accepted at most once, the window changed only at an accepted commit) | proved at a 16-packet window | missed: no proof exists | `make formal` |
| Proof of single disposition (one delivery, exception or drop record per input packet) | proved at four cache entries | missed: no proof exists | `make formal` |
| CI, the test command of this README in `.ci/run` | at most 80 minutes on 2 cores | 70 min 4 s on 2 cores (`taskset -c 0,1`, job counts from `nproc`) | `.ci/run` |
| Clock | 450 MHz in ASAP7 | met before placement at the slow corner: worst setup slack +99.5 ps (egress) and +200.7 ps (ingress), no failing endpoint | `make synth` |

The CBC figures use IPv6 tunnel traffic of one CBC SA at a time, measured
at the same ports as the GCM figures in the steady state.

The resume time runs from the dispatch that finds the error to the dispatch
of the first replayed packet, and the fill latency from a fill's read
address to the dispatch of its first packet (egress includes the lease
write).

Synthesis on ASAP7 (`make -j2 synth`, slow corner, 2.22 ns clock, data pins
only before placement):

| Build | Cells | Flops | Macros | Area (um2) | Worst setup slack (ps) | Setup TNS (ns) | Failing endpoints |
|---|---|---|---|---|---|---|---|
| Egress | 1,703,448 | 207,721 | 195 | 349,739 | +99.5 | 0 | 0 |
| Ingress | 1,991,289 | 239,430 | 199 | 400,394 | +200.7 | 0 | 0 |

The egress build took 49 min from start to timing report (Yosys 45 min at
3.5 GB peak) and the ingress build 55 min (Yosys 51 min at 3.9 GB), side by
side on 8 cores with test runs beside them. Hold is not repaired before the
clock tree is built, and both builds have a worst hold slack of -52.3 ps at
register-file macros against an ideal clock.

The area of every unit and the worst paths are in `doc/architecture.rst`
("Synthesis").

| Model | States | Time | Result | Measured by |
|---|---|---|---|---|
| `sa_messages` (2 SAs, 2 lines, one reset, one write error) | 4.7 million | 14 s | no error | `make model` |
| `sa_pipeline` (2 SAs, 1 line, window of 2) | 0.65 million | 7 s | no error | `make model` |

## Known issues

Limits of what is built:

- Up to 13 refetches can be in progress, 8 of them reading at once. With
  more than 8 in progress, dispatch reads one context at a time, and with
  more than 11 it reads none until a refetch ends, so that every
  uncorrectable error on a clean line finds a refetch slot. Packets of
  other SAs then wait as well.
- An egress line is dirty from its first processed packet, so only an
  error found before that packet is refetched; later errors fault the SA,
  as the rule for dirty lines requires.
- Ingress commits are in order, so while a commit waits for a refetch every
  commit behind it waits too (about 540 cycles), and the back editor backs
  up meanwhile.
- A miss in a set whose four ways are all busy waits in the lookup's wait
  queue of 8 descriptors while other SAs pass. Later packets of its SA, and
  later misses in its set, join the queue behind it. When the queue is full
  the lookup stalls until a way of a waiting set frees. The lookup also
  stalls while all 8 fill slots are busy, and a fill after an eviction
  waits for every pending snapshot, not only its own SA's.
- Near 2^64 - 1 an egress SA writes the saturated LEASE again for every
  packet, because fewer than 32,768 numbers always remain below it.
- In ingress the hard lifetime is checked at dispatch and counted at commit,
  so packets in flight when a limit is reached still commit.
- The SA table has no SECDED. A corrupted key gives a 0x06 drop, and a
  corrupted SA index sends the packet to an SA whose key fails its ICV.
- Before placement the synchronized reset is one unbuffered net with a
  transition of hundreds of nanoseconds. The timing script makes the paths
  it launches a false path, but a gate that takes the reset as a data input
  would still pass that transition on to the data path behind it. In the
  present netlists the only gates that take it are the three AXI4-Lite
  readies, which drive nothing but their ports (the loads of the reset net
  were listed in both builds with OpenSTA), but nothing in `make synth`
  checks for another.
- The worst egress path before placement (+99.5 ps) runs from the GCM plan
  pointer of the back editor, which also drives the read address of the
  plan RAM macros, through the job readiness to the dispatched counts of
  the line table. Its margin is the smallest in either build.
- A fetch of an SA can still be issued after the SA has faulted, when its
  packets were already waiting for that fetch behind a write-back of the SA
  that then fails (`faultsrc`, seed 93). No write follows: its lease write
  is discarded and the packets drop with reason 0x09. The specification
  sets no rule for reads after a fault.
- An egress flush waits for the lease write of a fetch, but a renewal asked
  by a packet dispatched just before the flush's snapshot can still be
  waiting for its B response when the flush write is raised (`flush_renew`
  sees it in about half of its streams). Both writes carry state sampled in
  issue order, so host memory never goes back to an older lease. When the
  renewal then fails, the flush write is already out and the flush
  completes with status 0x00. Whether "lease write" in the specification
  of a flush includes renewals is not stated.
- `faultsrc` at seed 202, which is not one of its listed runs, fails: in
  the combination of a flush write with packets in flight, the fourth
  write of SA 832 is answered DECERR and the flush completes with status
  0x00 where the test expects 0x04 (`faultsrc: 779 passed, 2 failed`). The
  SA's numbers are near 2^64 - 1, where every packet writes the lease, so
  this looks like the flush and renewal case above, but it has not been
  traced. Seeds 201 and 203 to 206 pass.
- The ingress run `wbqueue` queues a write-back of an SA behind a stalled
  write address and then refuses the SA's flush write. Which line the
  cache evicts cannot be seen at the ports, so the run passes even when no
  write of the SA was queued, and only the `c_wb_cancelled` cover point of
  `make coverage` shows that one was discarded.
- The top-level write-after-fault check of every run sees only faults that
  show at the ports (an error response on a fetch or a write). Faults from
  an uncorrectable word are checked only in `faultsrc` and `test-sac`, and
  in mid-stream `faultsrc` can bound the fault only by the first 0x09 record
  or `irq` after the broken word. The check stops when the install is
  written, not when it runs.
- That an uninstall's own write-back, once queued, cannot meet a fault of
  its SA is argued from the RTL (the uninstall starts only after the
  earlier writes of its SA are answered and the line has no packets) and
  is not tested.
- No test queues a write of an SA before a fault and installs the SA again
  while that write still waits in the write slots. That the write stays
  discarded rests on the sticky cancel bit of its slot and on the
  `sk_sac_mem` checker, which fires on any address loaded for a cancelled
  slot.
- In ingress a packet or commit whose own read is uncorrectable on a line
  that is already poisoned for another reason is not counted in
  `ECC_UNCORRECTABLE`.
- Commands wait behind a fence on the dispositions of every job dispatched
  before them, of any SA and on both paths, so while `m_axis_pkt` or
  `m_axis_rec` is held a command waits for all earlier packets, not only
  its own SA's. A drop for an SA that is not installed holds no line count
  and is not waited for if it is still between the lookup and the job queue
  when the command takes its copy of the job counts.
- When the lookup's wait queue is full, every SA stalls until an entry
  leaves. An entry of another SA in a waiting set queues even when a way
  is free.
- With 12 or 13 refetches in progress, dispatch reads no contexts. Whether
  this can deadlock when the refetches wait on lookup results held behind
  that stop has not been shown either way.
- `make pnr` does not pass. Each build has about 1.7 to 2.0 million cells,
  far past the 40,000 at which the requirements allow layout unit by unit,
  so the builds are laid out unit by unit from one configuration and SDC.
  The units are the modules of `syn/pnr/units.tsv`, which together contain
  every module of both builds, each with the parameters its instance gets.
  A unit above them (for example `sk_frm_back`, `sk_gcm`, `sk_cbh`,
  `sk_sac` and the two tops) holds the units below it as macros. A port
  between two units gets half the period on each side, a port that carries
  a port of the build gets the 600 ps of the block constraints against the
  clock port, and after the clock tree is built the ports between units
  are timed against the clock pin of the unit's median-latency flop.
  No unit has passed all of its checks yet, and the layouts listed as not
  run were not run on the present tree. Several units are far too large
  for one layout on these machines (`sk_gcm_aes` about 243,000 cells with
  its 28 rounds, `sk_sac_cmd` about 110,000, `sk_sac_dispatch` about
  122,000 with its job queue, `sk_sac_lines` about 98,000), and the rows
  above them cannot run before them.
- A combinational path through a unit from an input to an output gets no
  time under the even split. `sk_gcm_xor` (egress, `make pnr-unit
  PNR_UNIT=egress/sk_gcm_xor`) was laid out to the end with every net
  routed, no DRC violation and no hold violation, and misses setup by
  263.3 ps at WC and 147.4 ps at BC on four readies that follow input
  valids (`len_ready`, `ks_ready`, `gcm_fe_tready`, `tap_valid`). An
  earlier run of `sk_frm_back_emit` missed by about 340 ps on `hdr_pop`
  in the same way, and the worst synthesized egress path crosses
  `sk_frm_back`, the top and `sk_sac` as well. These handshakes need a
  register at the unit boundary or budgets taken from the synthesized
  build, and neither is done.
- `sk_frm_back_merge` (egress) stops in clock-tree synthesis. The clock
  tree of its register-file macros arrives later than that of its flops,
  and hold repair reaches the flow's buffer limit (3,792 buffers, worst
  hold slack -91.9 ps at the write-data pins of the `fakeregfile_32x46`
  macros). Before placement both builds already show -52.3 ps at such
  pins. Balancing the macro and flop sinks in clock-tree synthesis was
  not tried.
- `sk_frm_parse` and `sk_frm_back_hdr` (egress) were laid out to the end
  with every net routed, no DRC violation and setup met at both corners
  (worst slack +320.6 ps and +206.1 ps at WC). Both miss hold at BC on
  internal flops, by up to 2.6 ps on 5 endpoints (`handle_s2`,
  `v4_total_s2`) and by up to 3.3 ps on 22 endpoints. The flow repairs hold
  to a margin of 0 ps before routing, and routing takes the last
  picoseconds. A repair margin of some picoseconds was not tried.
- `sk_frm_back_emit` and `sk_sac_refetch` (egress) and `sk_lkp` (ingress)
  were stopped in detailed routing on the present tree, and every other
  row was not run on it.
- In `sk_evt` the AXI4-Lite readies are gated by `rst_n` so that an access
  in the first cycle after reset is taken. Under the unit split `rst_n`
  arrives at half the period and the readies leave 600 ps before the edge,
  which leaves about 460 ps less the unit's clock latency for the gate and
  its reset buffering. A registered ready would open one cycle later, and a
  copy of the synchronizer's last stage inside the unit could release in a
  different cycle from the one in the top, so neither was made.
- `make gls` does not pass. Icarus cannot compile either synthesized
  netlist within the memory of the project machines (the egress compile
  held 17.1 GB and was still growing), so neither netlist has been
  simulated at gate level.
- From unknown initial values the egress RTL sends no packet in Icarus
  (`make gls-rtl-egress`). `done_bits` in `sk_frm_back` and `slot_ready_q`
  in `sk_cbh_coll` are set by shifting a valid by a slot number that is X
  until it is first written, and a shift by an unknown amount is all X. In
  two-state logic a shifted zero stays zero, so the block does not depend
  on these values. The reset check passes on both builds' RTL, and the
  ingress traffic test passes on the RTL.
- When CBC packets arrive faster than the pool processes them, the front
  editor waits at the next CBC packet and GCM traffic behind it slows down
  as well. With one 1,500-byte CBC packet in two, GCM falls to 25.9 Gb/s in
  egress (`cbc_overload`).
- A CBC fill takes 141 cycles from its last read beat, against 19 or 23
  for GCM, and a GCM fill queued behind it waits.
- Each CBC engine holds two 256-bit round-key pairs and expands the rest of
  the schedule beside its AES round. With two 1,920-bit round-key slots it
  had 72,948 cells (`make synth-unit SYN_UNIT=sk_cbh_eng`), and the egress
  pool 671,297 (`make synth-unit SYN_UNIT=sk_cbh`). With the round-key
  pairs the egress engine has 52,332 cells, the ingress engine 63,653
  (77,357 before) and the egress pool 500,706 (same targets).
- The key-schedule and stage registers of `sk_gcm_aes` form one kept module
  of about 67,000 cells, above the few tens of thousands that each ABC run
  should get. Its 28 rounds are separate modules of about 6,000 cells.
- `sk_seq_ing` holds about 12,000 flops outside its RAMs, most of them in a
  write queue of window images.

Limits of the tests:

- `ecc_dual` (ingress, seed 74) fails and is listed in `TB_ING_KNOWN_FAIL`.
  It breaks one bit of a state word and one of a window word of a line and
  expects `ECC_CORRECTED` to rise by two, reading "one for each read of the
  state and window that does" in the specification as a state read and a
  window read. The build counts one. The specification must say which is
  meant, and either the test or the count then changes.

- Coverage meets 90% of lines and branches in every unit and in total,
  but 6 of the 152 cover points of `dv/coverage/cover_points.tsv` are not
  hit: a lost SA-fault event and a full CBC collector in both builds, and
  in ingress two ECC errors of one kind in one cycle and the back editor
  stalling the GCM tag. Targeted runs (`fault_pileup`, `store_full`,
  `cbc_full`, `ecc_corr`, and `cbc_coll_full`, `fault_lost`, `tag_stall`
  and `ecc_dual` in both builds where they exist) did not reach them, and
  the lost event may be out of reach from the ports. They are listed with
  their reasons in `dv/coverage/cover_missed.tsv`. Unit tests are not
  included in the coverage figures.
- The two proofs that the requirements name are not written, so neither
  runs in `make formal` and neither has a concurrent SVA counterpart: the
  replay commit of `sk_seq_ing` at a 16-packet window, and single
  disposition at four cache entries. No formal harness instantiates
  `sk_seq_ing` or the SA cache. Both hold their per-line state in RAMs of
  256 lines, and the line count is a fixed definition of the build, so
  either proof first needs an abstract RAM model for the proof and a way
  to reduce the cache, and the single-disposition rule also needs a split
  of the whole block into parts small enough to prove.
- `make formal` runs its proofs at reduced sizes: the `sk_lkp` table at 4
  sets of 4 ways, the `sk_buf` free list at 16 pages and the CBC collector
  at 4 slots. There is no proof of the SA cache, and the collector proof
  has no concurrent counterpart in `dv/sva`.

- `esp_check.py` cannot re-parse some valid packets with scapy, so `modes`
  and `dr04` send only TCP and UDP packets of at least 40 (IPv4) or 60
  (IPv6) bytes.
- The unit-test references of the back editors, `sk_seq_ing` and `sk_sac`
  were written by their designers. The top-level tests use the independent
  model.
- The model predicts LEASE exactly only for the first fetch. After evictions
  the context check accepts any lease from SEQ + 32,768 to SEQ + 98,303.
- The recovery tests reach internal state only through
  `dv/tb/sk_tb_sac_probe.svh` (cache line of an SA, dirty flag, bit flips in
  the RAM models, dispatch monitor points), so a renamed internal signal
  breaks every top-level test. Only the ingress `ecc_unc` run checks
  `ECC_UNCORRECTABLE` for an exact value; the others check that it grows.
- No test covers two commit-time error reports in one cycle. Counter
  saturation at 2^32 - 1 and a loss around a clear of a saturated
  `EVT_LOST` are run only in `test-evt`, from a preloaded counter state,
  and unit tests do not count toward coverage.
- Planted faults m20 and m30 survive and are waived as equivalent by
  reading, without an eqy proof. m17, m41 and m43 survive their tests and
  are proved equivalent by eqy (`dv/mutants/*.eqy`); the proofs of m17 and
  m41 start both copies with every register at zero.
- `fault_burst` and `fault_pileup` at the top level do not reach the SA
  cache's fault-event queue limit; only `test-sac` shows the lost events
  being counted. From the ports at most about 16 faults can be raised in 8
  cycles against a queue of 8 that drains one per cycle, so the limit may
  be out of reach of any top-level test.
