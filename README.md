# Skive-IPsec

Skive-IPsec is an inline IPsec ESP engine (RFC 4303) for one direction of a
100 Gb/s SmartNIC port, written in Verilog-2005. This release contains the
egress build, `sk_egress_top`. It takes IP packets tagged with a 12-bit SA
index on a 256-bit AXI4-Stream and sends them out as ESP packets protected
with AES-GCM-128 or AES-GCM-256 (RFC 4106), in tunnel or transport mode,
over IPv4 or IPv6, with optional UDP encapsulation (RFC 3948). Security
association contexts live in host memory and are cached on chip.

```
                 +---------+    descriptors    +------------------+
 s_axis_pkt ---->| sk_buf  |--tap-> sk_frm --->| sk_sac + sk_seq  |<--> m_axi
                 | 64 KiB  |        parser     | 256-line cache,  |     (contexts)
                 +---------+                   | fill, lease, ECC |
                      |                        +------------------+
                      | packet by handle              | jobs (keys, number,
                      v                               v      template)
                 +-----------+   text    +---------+   +-----------------+
                 | sk_frm    |---------->| sk_gcm  |-->| sk_frm back     |--> m_axis_pkt
                 | front     |           | AES-CTR |   | editor, 32 KiB  |
                 | editor    |           | GHASH   |   | hold buffer     |--> m_axis_rec
                 +-----------+           +---------+   +-----------------+
                                                               |
 s_axil <--> sk_evt: registers, command queue, event queue, records, irq
```

## Features

- AES-GCM-128 and AES-GCM-256 with two AES blocks and two GHASH blocks per
  cycle. The sequence number is the IV.
- Tunnel and transport mode, IPv4 and IPv6 inside and outside, UDP
  encapsulation with a computed UDP checksum over IPv6.
- 4,096 SAs behind a 256-line, 4-way cache with 8 fills and 4 write-backs
  outstanding. Packets of a missing SA wait while other SAs pass.
- Sequence lease in host memory, so no sequence number is sent twice across
  evictions, faults and resets. 32-bit and 64-bit (ESN) numbering with
  overflow as a hard expiry. Soft and hard byte and packet lifetimes.
- SECDED on every word of the context RAMs, with correction and a count.
- Exactly one delivery, exception or drop record per input packet.
  Fragments, IPv4 options and IPv6 extension headers go to the exception
  stream.
- Install and uninstall commands, an event queue and an interrupt.

The ports, the context layout in host memory, the records and the
registers are specified in `doc/interface.rst`. The unit connections are in
`doc/architecture.rst`, and the design-review cases and their tests are in
`doc/design_review.rst`. Software can use the register header
`include/sk_ipsec_regs.h`.

## Building and testing

You need Verilator 5.052, slang, Yosys, a C++ compiler, the OpenSSL
development headers and Python 3. The test command is:

    make venv && make -j4 lint test elab && make mutants

`make venv` installs scapy and cryptography into `build/venv` for the Python
checks.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the egress build. Waivers, each with its reason, are in `rtl/lint/waivers.vlt`. |
| `make test` | Unit tests, the reference-model self-test and the top-level regression, all self-checking on fixed seeds. |
| `make elab` | Yosys elaboration of the egress build, rejecting latches, combinational loops and undriven or multiply driven nets. |
| `make model` | The two Murphi models, checked with rumur (outside CI). |
| `make mutants` | Planted-fault runs from `dv/mutants/mutants.tsv`, each on a copy of the RTL against its test. The rows are deliberate test bugs. |
| `make synth` | Yosys and OpenSTA on ASAP7 at 450 MHz, slow corner (outside CI). `make synth-report` prints cells per unit, slack and the 20 worst paths. |

## Measured results

Throughput is Rb = 8N·F/M at F = 450 MHz, where M is the number of cycles
per packet at `m_axis_pkt` from the first to the last output beat of a
stream. The traffic is AES-GCM-256, IPv6 tunnel mode, 64 cached SAs and no
backpressure. Streams of 16, 32, 64 and 128 packets gave the same M.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| N = 1,500 bytes, 128-packet stream | at least 100 Gb/s | 108.0 Gb/s (M = 50.00) | `make test` (`perf`) |
| N = 240 bytes, 128-packet stream | at least 80 Gb/s | 86.4 Gb/s (M = 10.00) | `make test` (`perf`) |
| N = 64 bytes, 128-packet stream | M at most 5 | M = 5.00 (46.1 Gb/s) | `make test` (`perf`) |
| N = 1,500 bytes, 10% misses, 500-cycle memory | at least 90 Gb/s for cached SAs | 97.4 Gb/s (M = 55.44) | `make test` (`perf_miss`) |
| CBC with HMAC at 1,500 bytes | at least 24 Gb/s | not built | |
| Resume after an uncorrectable error on a clean line | fill latency plus 64 cycles | not built (the SA faults) | |
| Clock | 450 MHz in ASAP7 | not measured: the full-size run of `make synth` has not finished | `make synth` |

| Model | States | Time | Result | Measured by |
|---|---|---|---|---|
| `sa_messages` (2 SAs, 2 lines, one reset, one write error) | 4.7 million | 14 s | no error | `make model` |
| `sa_pipeline` (2 SAs, 1 line, window of 2) | 0.65 million | 7 s | no error | `make model` |

## Known issues

Features not built yet:

- The ingress build, `sk_lkp` and the AES-CBC with HMAC-SHA-256-128 pool.
  CBC SAs are fetched and leased, and their packets drop with reason 0x13.
- Invalidate, flush and the SA table commands, which answer with status
  0x01.
- The refetch after an uncorrectable ECC error on a clean line. Every
  uncorrectable error faults the SA, so the packets of a clean line are
  dropped instead of replayed and the resume target is not met.
- The per-reason, per-port and per-SA counters and the counter sweep after
  reset. `STATUS.READY` rises a few cycles after reset.
- `make coverage`, `make formal` and the eqy proof of the waived mutant.

Limits of what is built:

- Install and uninstall hold every lookup until the SA's line is quiet, so
  traffic of other SAs pauses during a command.
- The lookup stalls at the head of the line when every way of a set is busy,
  and a fill after an eviction waits for every pending snapshot, not only
  its own SA's.
- `sk_sac` queues at most 8 SA-fault events. Further faults in the same burst
  are not reported, and `EVT_LOST` does not count them.
- The clock has not been timed in ASAP7 on the full design. `make synth`
  runs the reference flow with the RAM wrappers tiled onto the platform's
  macros, but its full-size run did not finish in the time available.
- In the synthesized netlist a RAM's read data is defined only in the cycle
  after a read, while the simulation models hold it. No check yet shows
  that the units never rely on held read data.

Limits of the tests:

- ECC errors are injected only in the `sk_sac` unit test, not at the top
  level. The top-level driver never sends `tkeep` violations (the parser's
  unit test does), and commands racing packets of the same SA, ordinal wrap
  and ESN overflow at 2^64 are not tested at the top level.
- Throughput is measured without backpressure.
- `esp_check.py` cannot re-parse some valid packets with scapy, so `modes`
  and `dr04` send only TCP and UDP packets of at least 40 (IPv4) or 60
  (IPv6) bytes.
- The back editor's unit-test reference was written by its designer. The
  top-level tests use the independent model.
- The model predicts LEASE exactly only for the first fetch. After evictions
  the context check accepts any lease from SEQ + 32,768 to SEQ + 98,303.
- Planted fault m17 survives and is waived as equivalent by reading, without
  an eqy proof.
