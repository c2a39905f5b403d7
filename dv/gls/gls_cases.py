#!/usr/bin/env python3
"""Stimulus and output check of the gate-level testbench."""

import argparse
import os
import random
import struct
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "scripts"))

from scapy.layers.inet import IP, UDP  # noqa: E402
from scapy.layers.inet6 import IPv6  # noqa: E402
from scapy.packet import Raw  # noqa: E402

from sk_context import (  # noqa: E402
    Context, FLAG_CBC, FLAG_DSCP_SET, FLAG_ESN, FLAG_KEY256, FLAG_OUTER_V6,
    FLAG_TUNNEL, FLAG_UDP, FLAG_VALID)

SEED = 7205
CTX_BEATS = 16
OP_INSTALL = 1
OP_TABLE_INSERT = 5
STATUS_PROCESSED = 1
STATUS_BYPASS = 2
RECORD_DROP = 1
CASE_FILE = os.path.join(HERE, "..", "tests", "cases", "ingress_gcm.txt")

# Egress SAs as (index, flags, starting SEQ, inner versions and lengths)
EGRESS_PLAN = [
    (5, FLAG_TUNNEL, 0, [(4, 64), (6, 300), (4, 700)]),
    (70, FLAG_TUNNEL | FLAG_OUTER_V6 | FLAG_KEY256 | FLAG_UDP | FLAG_ESN
     | FLAG_DSCP_SET, 0xFFFFFFFE, [(6, 90), (4, 250), (6, 48)]),
    (131, 0, 1000, [(4, 120), (6, 333)]),
    (200, FLAG_CBC | FLAG_TUNNEL | FLAG_KEY256, 0, [(4, 100), (6, 180)]),
]

# Ingress packets taken from the fixed-seed cases by their ordinal there:
# two tunnel SAs (one with ESN across 2^32) and a transport SA, each from
# its first packet on so that the window sees the numbers in order, and
# two bypass packets
INGRESS_ORDINALS = list(range(0, 8)) + [35, 36, 37, 38, 40] + [46, 47, 48] + [
    106, 110]


def random_bytes(rng, count):
    return bytes(rng.getrandbits(8) for _ in range(count))


def beat_hex(data):
    """One 256-bit beat as hex, byte 0 in the low bits."""
    return data.ljust(32, b"\0")[::-1].hex()


def write_memory(path, images):
    with open(path, "w") as out:
        for sa_index, image in sorted(images.items()):
            out.write("@%x\n" % (sa_index * CTX_BEATS))
            for beat in range(CTX_BEATS):
                out.write(beat_hex(image[32 * beat:32 * beat + 32]) + "\n")


def write_packet(out, tuser, packet):
    out.write("pkt %d %d\n" % (tuser, len(packet)))
    for offset in range(0, len(packet), 32):
        out.write(beat_hex(packet[offset:offset + 32]) + "\n")


def inner_packet(rng, version, length):
    """UDP packet of exactly length bytes."""
    head = 48 if version == 6 else 28
    payload = Raw(random_bytes(rng, length - head))
    upper = UDP(sport=rng.randrange(1024, 65536), dport=rng.randrange(1, 1024))
    if version == 6:
        header = IPv6(src="2001:db8:1::%x" % rng.randrange(1, 65536),
                      dst="2001:db8:2::%x" % rng.randrange(1, 65536),
                      tc=rng.randrange(256), hlim=64)
    else:
        header = IP(src="10.0.%d.%d" % (rng.randrange(256), rng.randrange(1, 255)),
                    dst="10.9.0.%d" % rng.randrange(1, 255),
                    tos=rng.randrange(256), ttl=64, id=rng.randrange(65536))
    packet = bytes(header / upper / payload)
    assert len(packet) == length
    return packet


def template(rng, outer_v6):
    if outer_v6:
        header = bytes(IPv6(src="2001:db8:a::1", dst="2001:db8:b::2",
                            tc=0xB8, fl=rng.randrange(1 << 20), hlim=40))
    else:
        header = bytes(IP(src="192.0.2.10", dst="198.51.100.20", ttl=50,
                          flags="DF"))[:20]
    ports = struct.pack("!HH", rng.randrange(1024, 65536), 4500)
    return header.ljust(40, b"\0") + ports


def egress(folder):
    """Contexts and packets for the egress build."""
    rng = random.Random(SEED)
    images = {}
    commands = []
    packets = []
    for sa_index, flags, seq, sizes in EGRESS_PLAN:
        ctx = Context(flags=FLAG_VALID | flags,
                      spi=rng.randrange(0x100, 1 << 32),
                      salt=random_bytes(rng, 4), key=random_bytes(rng, 32),
                      hmac_key=random_bytes(rng, 32),
                      template=template(rng, bool(flags & FLAG_OUTER_V6)),
                      seq=seq)
        images[sa_index] = ctx.pack()
        commands.append((OP_INSTALL, sa_index, 0, 0))
        for version, length in sizes:
            packets.append((sa_index, inner_packet(rng, version, length)))
        print("gls_cases: egress SA %d flags 0x%03x, %d packets"
              % (sa_index, flags, len(sizes)))
    return images, commands, packets, (len(packets), len(packets), 0, 0)


def ingress(folder):
    """Contexts and packets for the ingress build, from the fixed cases."""
    contexts = {}
    cases = {}
    with open(CASE_FILE) as source:
        for line in source:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] == "sa":
                contexts[int(fields[1])] = (int(fields[2]),
                                            bytes.fromhex(fields[3]))
            elif fields[0] == "pkt":
                cases[int(fields[1])] = fields[2:]

    images = {}
    commands = []
    packets = []
    expected = []
    for ordinal in INGRESS_ORDINALS:
        lai, sa_index, verdict, _, wire, output = cases[ordinal]
        lai, sa_index = int(lai), int(sa_index)
        wire = bytes.fromhex(wire)
        if verdict != "bypass" and sa_index not in images:
            local, image = contexts[sa_index]
            images[sa_index] = image
            spi = Context.parse(image).spi
            commands.append((OP_TABLE_INSERT, sa_index, local, spi))
            commands.append((OP_INSTALL, sa_index, 0, 0))
        packets.append((lai, wire))
        expected.append("%d %d %s %s %d\n" % (len(expected), sa_index,
                                              verdict, output, len(wire)))
    with open(os.path.join(folder, "expect.txt"), "w") as out:
        out.writelines(expected)
    processed = sum(1 for line in expected if " deliver " in line)
    bypass = sum(1 for line in expected if " bypass " in line)
    records = len(expected) - processed - bypass
    print("gls_cases: ingress SAs %s, %d packets from %s"
          % (sorted(images), len(packets), os.path.basename(CASE_FILE)))
    return images, commands, packets, (len(packets), processed, bypass,
                                       records)


def prepare(build, folder):
    os.makedirs(folder, exist_ok=True)
    images, commands, packets, totals = (egress if build == "egress"
                                         else ingress)(folder)
    write_memory(os.path.join(folder, "mem.hex"), images)
    with open(os.path.join(folder, "stim.txt"), "w") as out:
        out.write("expect %d %d %d %d\n" % totals)
        for op, sa_index, lai, arg in commands:
            out.write("cmd %d %d %d %08x\n" % (op, sa_index, lai, arg))
        for tuser, packet in packets:
            write_packet(out, tuser, packet)
    print("gls_cases: %s stimulus of %d packets and %d commands in %s"
          % (build, len(packets), len(commands), folder))
    return 0


def check_ingress(folder):
    """Compare the ingress output with the expected dispositions."""
    expected = {}
    with open(os.path.join(folder, "expect.txt")) as source:
        for line in source:
            ordinal, sa_index, verdict, output, length = line.split()
            expected[int(ordinal)] = (int(sa_index), verdict, output,
                                      int(length))
    seen = {}
    passed = failed = 0
    with open(os.path.join(folder, "out.txt")) as source:
        lines = [line.split() for line in source if line.strip()]
    for fields in lines:
        try:
            if fields[0] == "pkt" and len(fields) == 5:
                ordinal, sa_index, status = map(int, fields[1:4])
                got = ("pkt", sa_index, status, fields[4])
            elif fields[0] == "rec" and len(fields) == 2:
                record = int(fields[1], 16)
                ordinal = (record >> 24) & 0xFFFF
                got = ("rec", (record >> 40) & 0xFFF, record >> 60,
                       (record >> 52) & 0xFF, (record >> 10) & 0x3FFF,
                       record & 0x3FF)
            else:
                raise ValueError("unknown line")
        except ValueError as error:
            print("  FAIL cannot parse %s: %s" % (" ".join(fields)[:60], error))
            failed += 1
            continue
        if ordinal in seen:
            print("  FAIL ordinal %d has a second disposition" % ordinal)
            failed += 1
        seen[ordinal] = got

    for ordinal, (sa_index, verdict, output, length) in sorted(expected.items()):
        got = seen.get(ordinal)
        if verdict == "deliver":
            want = ("pkt", sa_index, STATUS_PROCESSED, output)
        elif verdict == "bypass":
            want = ("pkt", 0, STATUS_BYPASS, output)
        else:
            reason = int(verdict.split(":")[1], 16)
            want = ("rec", sa_index, RECORD_DROP, reason, length, 0)
        if got == want:
            passed += 1
            print("  ordinal %d: %s ok" % (ordinal, verdict))
        else:
            print("  ordinal %d: FAIL %s expected, got %s"
                  % (ordinal, verdict, "nothing" if got is None else
                     str(got[:3]) if got[0] == "pkt" else str(got)))
            failed += 1
    for ordinal in sorted(set(seen) - set(expected)):
        print("  FAIL ordinal %d was never sent" % ordinal)
        failed += 1
    if not expected:
        print("  FAIL nothing expected")
        failed += 1
    print("gls_cases: %d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("action", choices=["egress", "ingress", "check"])
    parser.add_argument("folder")
    args = parser.parse_args()
    if args.action == "check":
        return check_ingress(args.folder)
    return prepare(args.action, args.folder)


if __name__ == "__main__":
    sys.exit(main())
