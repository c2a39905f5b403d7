# Skive-IPsec

Skive-IPsec is an inline IPsec ESP engine (RFC 4303) for one direction of a
100 Gb/s SmartNIC port, written in Verilog-2005. It ships as two builds from
one set of units. The egress build, `sk_egress_top`, takes IP packets tagged
with a 12-bit SA index and sends them out as ESP packets. The ingress build,
`sk_ingress_top`, finds the SA of each received ESP packet by its SPI and
local-address index, checks the ICV and the anti-replay window and delivers
the inner packet. Both use AES-GCM-128 or AES-GCM-256 (RFC 4106) on a
256-bit AXI4-Stream, in tunnel or transport mode, over IPv4 or IPv6, with
optional UDP encapsulation (RFC 3948). Security association contexts live in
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
                 | editor    |           | GHASH   |   | hold buffer     |--> m_axis_rec
                 +-----------+           +---------+   +-----------------+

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
- SECDED on every word of the context, sequence-state and window RAMs, with
  correction, scrubbing and a count.
- Exactly one delivery, exception or drop record per input packet.
  Fragments, IPv4 options and IPv6 extension headers go to the exception
  stream. Ingress non-ESP traffic passes as bypass.
- Install, uninstall, invalidate and flush commands (flush in egress), SA
  table commands in ingress, an event queue, per-reason, per-port and
  per-SA counters and an interrupt.

The ports, the context layout in host memory, the records and the
registers are specified in `doc/interface.rst`. The unit connections are in
`doc/architecture.rst`, and the review cases and their tests are in
`doc/design_review.rst`. Software can use the register header
`include/sk_ipsec_regs.h`.

## Building and testing

You need Verilator 5.052, slang, Yosys, eqy, a C++ compiler, the OpenSSL
development headers and Python 3. The test command is:

    make venv && make -j4 lint test elab && make mutants

`make venv` installs scapy and cryptography into `build/venv` for the Python
checks.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds. Waivers, each with its reason, are in `rtl/lint/waivers.vlt`. |
| `make test` | Unit tests, the reference-model self-tests and the egress and ingress top-level regressions, all self-checking on fixed seeds. The RAM models return random data whenever the macros leave read data undefined. |
| `make elab` | Yosys elaboration of both builds, rejecting latches, combinational loops and undriven or multiply driven nets. |
| `make model` | The two Murphi models, checked with rumur (outside CI). |
| `make mutants` | Planted-fault runs from `dv/mutants/mutants.tsv`, each on a copy of the RTL against its test. The rows are deliberate test bugs. A survivor passes only with an eqy proof in `dv/mutants` or a written waiver (at most two). |
| `make synth` | Yosys and OpenSTA on ASAP7 at 450 MHz, slow corner (outside CI). `make synth-report` prints cells per unit, slack and the 20 worst paths. |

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
| Ingress, 10% misses | at least 90 Gb/s for cached SAs | not measured | |
| CBC with HMAC at 1,500 bytes | at least 24 Gb/s | not built | |
| Resume after an uncorrectable error on a clean line | fill latency plus 64 cycles | not built (the SA faults) | |
| Clock | 450 MHz in ASAP7 | not measured on the full design yet | `make synth` |

| Model | States | Time | Result | Measured by |
|---|---|---|---|---|
| `sa_messages` (2 SAs, 2 lines, one reset, one write error) | 4.7 million | 14 s | no error | `make model` |
| `sa_pipeline` (2 SAs, 1 line, window of 2) | 0.65 million | 7 s | no error | `make model` |

## Known issues

Features not built yet:

- The AES-CBC with HMAC-SHA-256-128 pool. CBC SAs are fetched and leased,
  and their packets drop with reason 0x13.
- The refetch after an uncorrectable ECC error on a clean line. Every
  uncorrectable error faults the SA, so the packets of a clean line are
  dropped instead of replayed and the resume target is not met. In ingress
  a commit that meets an uncorrectable window word is refused and its
  packet dropped as a replay (0x0C).
- Flush in the ingress build (status 0x01).
- `ECC_UNCORRECTABLE` has no source yet and reads 0.
- `make coverage` and `make formal`, which CI adds once the CBC pool runs at
  the top level.
- Ingress throughput with 10% misses against the 500-cycle memory is not
  measured.

Limits of what is built:

- The lookup stalls at the head of the line when every way of a set is busy,
  and a fill after an eviction waits for every pending snapshot, not only
  its own SA's.
- Near 2^64 - 1 an egress SA writes the saturated LEASE again for every
  packet, because fewer than 32,768 numbers always remain below it.
- In ingress the hard lifetime is checked at dispatch and counted at commit,
  so packets in flight when a limit is reached still commit.
- The SA table has no SECDED. A corrupted key gives a 0x06 drop, and a
  corrupted SA index sends the packet to an SA whose key fails its ICV.
- The clock has not been timed in ASAP7 on the committed tree. One
  full-size `make synth` of the egress build, on an earlier state of the
  tree (before the last changes to the SA cache, `sk_evt` and the RAM
  models), finished with 1.14 million cells and 122 macros and missed
  450 MHz before placement: setup WNS -140.7 ps and TNS -111.8 ns at the
  slow corner, every failing path inside `sk_sac` (50 logic levels from the
  lookup descriptor to the park-list link registers). No fix has been made
  yet, and the ingress build has not been synthesized.

Limits of the tests:

- ECC errors are injected in the `sk_sac`, `sk_seq_ing` and `sk_evt` unit
  tests, not at the top level.
- The ingress top level does not yet start from random initial state or
  inject ECC errors, and the counters are checked against a model only in
  the `sk_evt` unit test.
- `esp_check.py` cannot re-parse some valid packets with scapy, so `modes`
  and `dr04` send only TCP and UDP packets of at least 40 (IPv4) or 60
  (IPv6) bytes.
- The unit-test references of the back editors were written by their
  designers. The top-level tests use the independent model.
- The model predicts LEASE exactly only for the first fetch. After evictions
  the context check accepts any lease from SEQ + 32,768 to SEQ + 98,303.
- Planted faults m20 and m30 survive and are waived as equivalent by
  reading, without an eqy proof. m17, m41 and m43 survive their tests and
  are proved equivalent by eqy (`dv/mutants/*.eqy`); the proofs of m17 and
  m41 start both copies with every register at zero.
- `fault_burst` at the top level does not reach the SA cache's fault-event
  queue limit; only `test-sac` shows the lost events being counted.
