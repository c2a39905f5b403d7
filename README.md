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

    make venv && make -j4 lint test elab

`make venv` installs scapy and cryptography into `build/venv` for the Python
checks.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the egress build. Waivers, each with its reason, are in `rtl/lint/waivers.vlt`. |
| `make test` | Unit tests, the reference-model self-test and the top-level regression, all self-checking on fixed seeds. |
| `make elab` | Yosys elaboration of the egress build, rejecting latches, combinational loops and undriven or multiply driven nets. |
| `make model` | The two Murphi models, checked with rumur (outside CI). |
| `make mutants` | Planted-fault runs from `dv/mutants/mutants.tsv`. |
| `make synth` | Yosys and OpenSTA on ASAP7 at 450 MHz (outside CI). |

## Measured results

Figures are filled in from the runs named in the table.

## Known issues

- The ingress build, `sk_lkp` and the AES-CBC with HMAC-SHA-256-128 pool are
  not built. CBC SAs drop with reason 0x13.
- Invalidate, flush and the SA table commands answer with status 0x01.
