#!/usr/bin/env python3
"""Ingress reference model checks against scapy and the packet rules."""

import argparse
import ctypes
import os
import random
import struct
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
SCRIPTS = os.path.join(HERE, "..", "scripts")
sys.path.insert(0, SCRIPTS)

from scapy.layers.inet import ICMP, IP, TCP, UDP  # noqa: E402
from scapy.layers.inet6 import IPv6  # noqa: E402
from scapy.layers.ipsec import ESP, SecurityAssociation  # noqa: E402
from scapy.packet import Raw  # noqa: E402

from gen_ingress import (  # noqa: E402
    cbc_open, decapsulated_ecn, ones_add, relength, traffic_class,
    transport_expect, with_ecn)
from sk_context import (  # noqa: E402
    Context, FLAG_CBC, FLAG_ESN, FLAG_INGRESS, FLAG_KEY256, FLAG_OUTER_V6,
    FLAG_TUNNEL, FLAG_UDP, FLAG_VALID, OFFSET_BYTES, OFFSET_SEQ,
    OFFSET_STATE, STATE_CHECKED_OUT, STATE_HARD_EXPIRED, STATE_SOFT_EXPIRED)

ARRAY_BYTES = 10240
SEED = 20240917
WINDOW = 1024
PROCESSED, BYPASS, EXCEPTION, DROP = 1, 2, 3, 0
INGRESS = FLAG_VALID | FLAG_INGRESS
INFO_WORDS = 10
CBC_BLOCK = 16


class Model:
    """ctypes view of the ingress entry points."""

    def __init__(self, path):
        lib = ctypes.CDLL(path)
        ull = ctypes.c_ulonglong
        lib.skm_ing_packet.argtypes = [
            ctypes.c_int, ctypes.c_int, ctypes.c_char_p, ctypes.c_int,
            ctypes.c_int, ctypes.c_int, ctypes.c_char_p,
            ctypes.POINTER(ctypes.c_int),
            ctypes.POINTER(ull), ctypes.POINTER(ull),
            ctypes.POINTER(ctypes.c_int), ctypes.POINTER(ctypes.c_int),
            ctypes.POINTER(ull)]
        lib.skm_ing_ctx_sync.argtypes = [ctypes.c_int, ctypes.c_char_p]
        lib.skm_ing_ctx_image.argtypes = [ctypes.c_int, ctypes.c_char_p]
        lib.skm_ing_ctx_compare.argtypes = [ctypes.c_int, ctypes.c_char_p]
        lib.skm_ing_flush_image.argtypes = [ctypes.c_int, ctypes.c_char_p]
        lib.skm_ing_top.restype = ull
        lib.skm_ing_window_bit.argtypes = [ctypes.c_int, ull]
        lib.skm_ing_encap.argtypes = [
            ctypes.c_char_p, ctypes.c_char_p, ctypes.c_int, ull,
            ctypes.c_char_p, ctypes.c_char_p, ctypes.POINTER(ctypes.c_int),
            ctypes.c_char_p]
        lib.skm_ing_icv_ok.argtypes = [ctypes.c_char_p, ctypes.c_char_p,
                                       ctypes.c_int, ull]
        self.lib = lib

    def init(self):
        self.lib.skm_ing_init()

    def reset(self):
        self.lib.skm_ing_reset()

    def sync(self, sa, image):
        self.lib.skm_ing_ctx_sync(sa, bytes(image))

    def install(self, sa):
        self.lib.skm_ing_install(sa)

    def uninstall(self, sa):
        self.lib.skm_ing_uninstall(sa)

    def fault(self, sa):
        self.lib.skm_ing_fault(sa)

    def invalidate(self, sa):
        self.lib.skm_ing_invalidate(sa)

    def flush_image(self, sa):
        buffer = ctypes.create_string_buffer(512)
        status = self.lib.skm_ing_flush_image(sa, buffer)
        return status, buffer.raw

    def flush(self, sa):
        return self.lib.skm_ing_flush(sa)

    def insert(self, spi, lai, sa):
        return self.lib.skm_ing_lkp_insert(to_int(spi), lai, sa)

    def delete(self, spi, lai):
        return self.lib.skm_ing_lkp_delete(to_int(spi), lai)

    def table_set(self, spi, lai):
        return self.lib.skm_ing_lkp_set(to_int(spi), lai)

    def udp_port(self, port):
        self.lib.skm_ing_set_udp_port(port)

    def top(self, sa):
        return self.lib.skm_ing_top(sa)

    def bit(self, sa, number):
        return self.lib.skm_ing_window_bit(sa, number)

    def ctx_image(self, sa):
        buffer = ctypes.create_string_buffer(512)
        self.lib.skm_ing_ctx_image(sa, buffer)
        return buffer.raw

    def ctx_compare(self, sa, image):
        return self.lib.skm_ing_ctx_compare(sa, bytes(image))

    def packet(self, lai, ordinal, packet, lookup=-1, length=None,
               racing=0):
        length = len(packet) if length is None else length
        data = ctypes.create_string_buffer(bytes(packet[:ARRAY_BYTES]),
                                           ARRAY_BYTES)
        out = ctypes.create_string_buffer(ARRAY_BYTES)
        out_len = ctypes.c_int()
        rec = ctypes.c_ulonglong()
        seq = ctypes.c_ulonglong()
        info = (ctypes.c_int * INFO_WORDS)()
        nevt = ctypes.c_int()
        events = (ctypes.c_ulonglong * 4)()
        status = self.lib.skm_ing_packet(
            lai, ordinal, data, length, lookup, racing, out,
            ctypes.byref(out_len),
            ctypes.byref(rec), ctypes.byref(seq), info, ctypes.byref(nevt),
            events)
        return Verdict(status, out.raw[:out_len.value], rec.value, seq.value,
                       list(info), [events[i] for i in range(nevt.value)])

    def encap(self, image, inner, seq, iv, outer=b"", next_header=-1,
              pad=-1, corrupt=-1, sport=4500, dport=4500, aad_high=-1,
              flip=0, pad_field=-1):
        out = ctypes.create_string_buffer(ARRAY_BYTES)
        opts = (ctypes.c_int * 8)(next_header, pad, corrupt, sport, dport,
                                  aad_high, flip, pad_field)
        length = self.lib.skm_ing_encap(
            bytes(image), bytes(inner), len(inner), seq, bytes(iv),
            bytes(outer).ljust(40, b"\0"), opts, out)
        return out.raw[:length] if length > 0 else None

    def icv_ok(self, image, packet, seq):
        return self.lib.skm_ing_icv_ok(bytes(image), bytes(packet),
                                       len(packet), seq)


class Verdict:
    def __init__(self, status, out, rec, seq, info, events):
        self.status = status
        self.out = out
        self.rec = rec
        self.seq = seq
        self.info = info
        self.events = events

    @property
    def reason(self):
        return (self.rec >> 52) & 0xFF

    @property
    def sa(self):
        return self.info[0]

    @property
    def alternatives(self):
        return [r for r in range(32) if self.info[1] >> r & 1]

    @property
    def before(self):
        """Reasons given before decryption."""
        return [r for r in range(32) if self.info[8] >> r & 1]

    @property
    def after(self):
        """Reasons given after decryption."""
        return [r for r in range(32) if self.info[9] >> r & 1]

    def __repr__(self):
        return "status %d reason 0x%02x seq %d info %s events %s" % (
            self.status, self.reason, self.seq, self.info,
            ["%016x" % e for e in self.events])


class Results:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, name, condition, detail=""):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            print("  FAIL %s %s" % (name, detail))
        return condition


def to_int(value):
    """An unsigned 32-bit value as the C int that the entry points take."""
    return value - (1 << 32) if value >= 1 << 31 else value


def record_word(kind, reason, sa, ordinal, length):
    return (kind << 60) | (reason << 52) | (sa << 40) | (ordinal << 24) | \
        (length << 10)


def event_word(kind, sa, info=0):
    return (kind << 56) | (sa << 40) | info


def rand_bytes(rng, count):
    return bytes(rng.getrandbits(8) for _ in range(count))


def table_set(spi, lai):
    """Set of a key, written out from the specification."""
    bits = [(spi >> k) & 1 for k in range(32)]
    value = 0
    for k in range(10):
        high = (lai >> k) & 1 if k < 8 else bits[30 + k - 8]
        value |= (bits[k] ^ bits[10 + k] ^ bits[20 + k] ^ high) << k
    return value


def random_inner(rng, version=None, size=None, ecn=None, addresses=None):
    if version is None:
        version = rng.choice([4, 6])
    if size is None:
        size = rng.choice([0, 1, 2, 3, rng.randrange(0, 64),
                           rng.randrange(0, 1500), rng.randrange(1500, 8000)])
    payload = Raw(rand_bytes(rng, size))
    tos = rng.randrange(64) << 2 | (rng.randrange(4) if ecn is None else ecn)
    if version == 4:
        header = IP(src="10.%d.%d.%d" % tuple(rng.randrange(256)
                                              for _ in range(3)),
                    dst="192.168.%d.%d" % (rng.randrange(256),
                                           rng.randrange(256)),
                    ttl=rng.randrange(1, 256), tos=tos,
                    id=rng.randrange(65536), flags=rng.choice([0, "DF"]))
        upper = rng.choice([UDP(sport=rng.randrange(65536), dport=53),
                            TCP(sport=rng.randrange(65536), dport=443),
                            ICMP()])
    else:
        header = IPv6(src="2001:db8::%x" % rng.randrange(1, 65536),
                      dst="2001:db8:1::%x" % rng.randrange(1, 65536),
                      hlim=rng.randrange(1, 256), tc=tos,
                      fl=rng.randrange(1 << 20))
        upper = rng.choice([UDP(sport=rng.randrange(65536), dport=53),
                            TCP(sport=rng.randrange(65536), dport=443)])
    if addresses is not None:
        header.src, header.dst = addresses
    return bytes(header / upper / payload)


def random_outer(rng, v6, ecn):
    if v6:
        return IPv6(src="2001:db8:f::%x" % rng.randrange(1, 65536),
                    dst="2001:db8:e::%x" % rng.randrange(1, 65536),
                    hlim=rng.randrange(1, 256),
                    tc=rng.randrange(64) << 2 | ecn)
    return IP(src="172.16.0.%d" % rng.randrange(1, 255),
              dst="172.17.0.%d" % rng.randrange(1, 255),
              ttl=rng.randrange(1, 256), tos=rng.randrange(64) << 2 | ecn,
              id=rng.randrange(65536), flags=rng.choice([0, "DF"]))


def header_length(packet):
    return 40 if packet[0] >> 4 == 6 else 20


def fix_ipv4(packet):
    """Set the IPv4 total length and checksum of a hand-built packet."""
    packet = bytearray(packet)
    struct.pack_into("!H", packet, 2, len(packet))
    header = IP(bytes(packet[:20]))
    header.remove_payload()
    header.len = len(packet)
    del header.chksum
    return bytes(header)[:20] + bytes(packet[20:])


def algorithms(ctx):
    """scapy's names and keys for the cipher of a context."""
    if ctx.has(FLAG_CBC):
        return {"crypt_algo": "AES-CBC", "crypt_key": ctx.key_bytes,
                "auth_algo": "SHA2-256-128", "auth_key": ctx.hmac_key}
    return {"crypt_algo": "AES-GCM", "crypt_key": ctx.key_bytes + ctx.salt}


def scapy_encrypt(ctx, packet, seq, iv, tunnel_header=None, sport=4500):
    """ESP packet as scapy's SecurityAssociation builds it."""
    udp = UDP(sport=sport, dport=4500) if ctx.has(FLAG_UDP) else None
    sa = SecurityAssociation(
        ESP, spi=ctx.spi, seq_num=seq & 0xFFFFFFFF,
        tunnel_header=tunnel_header, nat_t_header=udp,
        esn_en=ctx.has(FLAG_ESN), esn=seq >> 32, **algorithms(ctx))
    inner = IPv6(packet) if packet[0] >> 4 == 6 else IP(packet)
    return bytes(sa.encrypt(inner, seq_num=seq & 0xFFFFFFFF, iv=iv,
                            esn_en=ctx.has(FLAG_ESN), esn=seq >> 32))


def scapy_decrypt(ctx, wire, seq):
    """Inner packet as scapy's SecurityAssociation returns it, or None."""
    outer = IPv6 if wire[0] >> 4 == 6 else IP
    length = header_length(wire)
    if ctx.has(FLAG_UDP):
        packet = (outer(wire[:length]) / UDP(wire[length:length + 8])
                  / ESP(wire[length + 8:]))
    else:
        packet = outer(wire)
    sa = SecurityAssociation(
        ESP, spi=ctx.spi,
        tunnel_header=outer() if ctx.has(FLAG_TUNNEL) else None,
        nat_t_header=UDP() if ctx.has(FLAG_UDP) else None,
        esn_en=ctx.has(FLAG_ESN), esn=seq >> 32, **algorithms(ctx))
    try:
        return bytes(sa.decrypt(packet))
    except Exception:
        return None


def expected_delivery(ctx, wire, plain):
    """Apply the RFC 6040 and RFC 3948 rules to scapy's decryption."""
    if ctx.has(FLAG_TUNNEL):
        outer_ecn = traffic_class(wire) & 3
        inner_ecn = traffic_class(plain) & 3
        ecn = decapsulated_ecn(outer_ecn, inner_ecn)
        if ecn is None:
            return None
        return with_ecn(plain, ecn) if ecn != inner_ecn else plain
    return transport_expect(ctx, plain, wire)


def make_ctx(rng, flags, **fields):
    fields.setdefault("spi", rng.randrange(0x100, 1 << 32))
    if flags & FLAG_CBC:
        fields.setdefault("hmac_key", rand_bytes(rng, 32))
    return Context(flags=INGRESS | flags, salt=rand_bytes(rng, 4),
                   key=rand_bytes(rng, 32), **fields)


def add_sa(model, sa, ctx, lai, install=True):
    model.sync(sa, ctx.pack())
    if install:
        model.install(sa)
    return model.insert(ctx.spi, lai, sa)


def test_scapy(model, results, count):
    """scapy-made ESP packets through the model, and model-made ones
    through scapy."""
    print("scapy compare: %d packets each way" % count)
    rng = random.Random(SEED)
    model.init()
    sas = {}
    for number, sa_index in enumerate(rng.sample(range(4096), 32)):
        flags = 0
        for bit, flag in enumerate((FLAG_TUNNEL, FLAG_OUTER_V6, FLAG_UDP,
                                    FLAG_ESN, FLAG_KEY256)):
            if number >> bit & 1:
                flags |= flag
        top = rng.choice([0, 5, rng.randrange(1 << 31)])
        if flags & FLAG_ESN:
            top = rng.choice([(1 << 32) - 3, rng.randrange(1 << 40)])
        ctx = make_ctx(rng, flags, seq=top)
        if not ctx.has(FLAG_TUNNEL) and ctx.has(FLAG_UDP):
            ctx.adjust = rng.randrange(1 << 16)
        lai = rng.randrange(256)
        status = add_sa(model, sa_index, ctx, lai)
        results.check("insert sa %d" % sa_index, status == 0)
        sas[sa_index] = [ctx, lai, top]

    # Decrypt scapy's packets
    for ordinal in range(count):
        sa_index = rng.choice(list(sas))
        ctx, lai, top = sas[sa_index]
        seq = top + 1
        sas[sa_index][2] = seq
        tunnel_header = None
        version = 6 if ctx.has(FLAG_OUTER_V6) else 4
        if ctx.has(FLAG_TUNNEL):
            tunnel_header = random_outer(rng, version == 6,
                                         rng.randrange(4))
            version = None
        packet = random_inner(rng, version)
        if ctx.has(FLAG_TUNNEL) and traffic_class(tunnel_header.build()) \
                & 3 == 3 and traffic_class(packet) & 3 == 0:
            packet = with_ecn(packet, 2)
        wire = scapy_encrypt(ctx, packet, seq, rand_bytes(rng, 8),
                             tunnel_header, rng.randrange(1024, 65536))
        if ctx.has(FLAG_UDP) and wire[0] >> 4 == 6:
            rebuilt = IPv6(wire[:40]) / UDP(wire[40:48]) / Raw(wire[48:])
            del rebuilt[UDP].chksum
            wire = bytes(rebuilt)
        got = model.packet(lai, ordinal & 0xFFFF, wire)
        name = "scapy ordinal %d sa %d flags 0x%03x len %d" % (
            ordinal, sa_index, ctx.flags, len(wire))
        if not results.check(name, got.status == PROCESSED and got.rec == 0
                             and got.seq == seq and got.sa == sa_index,
                             repr(got)):
            continue
        plain = scapy_decrypt(ctx, wire, seq)
        wanted = expected_delivery(ctx, wire, plain)
        if not results.check(name + " bytes", got.out == wanted,
                             "len %d vs %d" % (len(got.out), len(wanted))):
            for i, (a, b) in enumerate(zip(got.out, wanted)):
                if a != b:
                    print("    first difference at byte %d" % i)
                    break
        if (ordinal + 1) % 100 == 0:
            print("  %d packets, %d failed" % (ordinal + 1, results.failed))

    # Let scapy decrypt the testbench's encapsulation
    for number in range(count):
        sa_index = rng.choice(list(sas))
        ctx, lai, top = sas[sa_index]
        seq = rng.randrange(1, 1 << (64 if ctx.has(FLAG_ESN) else 32))
        outer = b""
        if ctx.has(FLAG_TUNNEL):
            outer = random_outer(rng, ctx.has(FLAG_OUTER_V6), 0).build()
            packet = random_inner(rng)
        else:
            packet = random_inner(rng, 6 if ctx.has(FLAG_OUTER_V6) else 4)
        wire = model.encap(ctx.pack(), packet, seq, rand_bytes(rng, 8), outer,
                           sport=rng.randrange(65536))
        plain = scapy_decrypt(ctx, wire, seq)
        name = "encap %d sa %d flags 0x%03x" % (number, sa_index, ctx.flags)
        if ctx.has(FLAG_TUNNEL):
            results.check(name, plain == packet)
        else:
            results.check(name, plain is not None and
                          plain[header_length(plain):] ==
                          packet[header_length(packet):])
        results.check(name + " icv", model.icv_ok(ctx.pack(), wire, seq) == 1)
        if ctx.has(FLAG_UDP) and wire[0] >> 4 == 6:
            check = IPv6(wire)[UDP].chksum
            rebuilt = IPv6(wire)
            del rebuilt[UDP].chksum
            results.check(name + " UDP checksum",
                          check == IPv6(bytes(rebuilt))[UDP].chksum)


class Bench:
    """One SA of directed checks, with its own sender."""

    def __init__(self, model, rng, sa, flags=0, lai=7, install=True,
                 **fields):
        self.model = model
        self.rng = rng
        self.sa = sa
        self.lai = lai
        self.ctx = make_ctx(rng, flags, **fields)
        self.ordinal = 0
        add_sa(model, sa, self.ctx, lai, install)

    def wire(self, seq, inner=None, outer_ecn=0, **opts):
        if inner is None:
            version = 6 if self.ctx.has(FLAG_OUTER_V6) else 4
            if self.ctx.has(FLAG_TUNNEL):
                version = self.rng.choice([4, 6])
            inner = random_inner(self.rng, version, self.rng.randrange(100),
                                 self.rng.choice([1, 2]))
        outer = b""
        if self.ctx.has(FLAG_TUNNEL):
            outer = random_outer(self.rng, self.ctx.has(FLAG_OUTER_V6),
                                 outer_ecn).build()
        iv_len = CBC_BLOCK if self.ctx.has(FLAG_CBC) else 8
        return self.model.encap(self.ctx.pack(), inner, seq,
                                rand_bytes(self.rng, iv_len), outer, **opts)

    def send(self, seq=None, wire=None, racing=0, **opts):
        if wire is None:
            wire = self.wire(seq, **opts)
        self.ordinal += 1
        return self.model.packet(self.lai, self.ordinal, wire, racing=racing)

    def verdict(self, seq, **opts):
        got = self.send(seq, **opts)
        return got.status, got.reason


def test_window(model, results):
    """Number inference, window checks and commits."""
    print("window")
    rng = random.Random(SEED + 1)
    model.init()

    # Move, replay, out of order and below the window
    bench = Bench(model, rng, 3, seq=0)
    results.check("number 0 below", bench.verdict(0) == (DROP, 0x0D))
    results.check("first", bench.verdict(1) == (PROCESSED, 0))
    results.check("replay", bench.verdict(1) == (DROP, 0x0C))
    results.check("jump", bench.verdict(1500) == (PROCESSED, 0))
    results.check("top", model.top(3) == 1500)
    results.check("oldest in window", bench.verdict(477) == (PROCESSED, 0))
    results.check("just below", bench.verdict(476) == (DROP, 0x0D))
    results.check("old replay", bench.verdict(477) == (DROP, 0x0C))
    results.check("bits", model.bit(3, 1500) == 1 and model.bit(3, 477) == 1
                  and model.bit(3, 478) == 0 and model.bit(3, 1) == 0)
    results.check("jump past the window", bench.verdict(2600) == (PROCESSED, 0))
    results.check("window cleared", model.bit(3, 1500) == 0
                  and model.bit(3, 2600) == 1)
    results.check("shift keeps bits", bench.verdict(2601) == (PROCESSED, 0)
                  and model.bit(3, 2600) == 1)
    got = bench.send(0xFFFFFFFF)
    results.check("largest 32-bit number", got.status == PROCESSED
                  and got.seq == 0xFFFFFFFF)

    # Walk the RFC 4303 Appendix A table with ESN
    cases = [
        # top, low half, expected number or None for below the window
        ((5 << 32) + 5000, 4000, (5 << 32) + 4000),
        ((5 << 32) + 5000, 3977, (5 << 32) + 3977),
        ((5 << 32) + 5000, 3976, (6 << 32) + 3976),
        ((5 << 32) + 5000, 5001, (5 << 32) + 5001),
        ((5 << 32) + 5000, 0, (6 << 32)),
        ((5 << 32) + 1023, 0, (5 << 32)),
        ((5 << 32) + 1023, 0xFFFFFFFF, (5 << 32) + 0xFFFFFFFF),
        ((5 << 32) + 10, 0xFFFFFC0B, (4 << 32) + 0xFFFFFC0B),
        ((5 << 32) + 10, 0xFFFFFC0A, (5 << 32) + 0xFFFFFC0A),
        ((5 << 32) + 10, 11, (5 << 32) + 11),
        ((5 << 32) + 10, 0xFFFFFFFF, (4 << 32) + 0xFFFFFFFF),
        (10, 0xFFFFFFFF, None),
        (10, 3, 3),
        ((0xFFFFFFFF << 32) + 0xFFFFFF00, 5, None),
        ((0xFFFFFFFF << 32) + 0xFFFFFF00, 0xFFFFFFF0,
         (0xFFFFFFFF << 32) + 0xFFFFFFF0),
    ]
    for number, (top, low, wanted) in enumerate(cases):
        sa = 100 + number
        bench = Bench(model, rng, sa, FLAG_ESN, lai=number, seq=top)
        seq = wanted if wanted is not None else ((top >> 32) << 32) | low
        got = bench.send(wire=bench.wire(seq & ((1 << 64) - 1)))
        name = "ESN top 0x%x low 0x%x" % (top, low)
        if wanted is None:
            results.check(name, got.status == DROP and got.reason == 0x0D
                          and got.alternatives == [], repr(got))
        else:
            results.check(name, got.status == PROCESSED and got.seq == wanted,
                          repr(got))

    # A low half that wraps at the window edge, under a forged high half
    top = (3 << 32) + 100
    bench = Bench(model, rng, 200, FLAG_ESN, lai=50, seq=top)
    edge = top - (WINDOW - 1)
    for number, forged in ((edge, 3), (edge + 5, 3), (edge - 1, 2)):
        low = number & 0xFFFFFFFF
        inferred = number if number >= edge else (3 << 32) | low
        wire = bench.wire(inferred, aad_high=forged)
        got = bench.send(wire=wire)
        results.check("low half 0x%08x under forged high half %d"
                      % (low, forged), got.status == DROP
                      and got.reason == 0x0E and got.seq == inferred
                      and model.top(200) == top, repr(got))
    results.check("window untouched by the forgeries",
                  bench.verdict(edge) == (PROCESSED, 0)
                  and bench.verdict(edge + 5) == (PROCESSED, 0)
                  and model.top(200) == top)
    ahead = (3 << 32) | ((edge - 1) & 0xFFFFFFFF)
    results.check("below the edge is far ahead", bench.send(ahead).seq
                  == ahead and model.top(200) == ahead)

    # Reasons that dispatch before a racing commit can give
    bench = Bench(model, rng, 201, seq=5000)
    bench.verdict(5001)
    got = bench.send(5001, flip=1)
    results.check("forged replay without a race",
                  got.reason == 0x0C and got.alternatives == [], repr(got))
    got = bench.send(5001, flip=1, racing=1)
    results.check("forged replay racing its original shows its ICV failure",
                  got.reason == 0x0C and got.alternatives == [0x0E],
                  repr(got))
    got = bench.send(5001, racing=1)
    results.check("replay racing its original drops at the commit",
                  got.reason == 0x0C and got.alternatives == [], repr(got))
    bench.verdict(6500)
    got = bench.send(5400, racing=1)
    results.check("below may show as a replay at commit",
                  got.reason == 0x0D and got.alternatives == [0x0C],
                  repr(got))
    got = bench.send(5400, racing=0)
    results.check("below without a race",
                  got.reason == 0x0D and got.alternatives == [], repr(got))
    inner = random_inner(rng, 4, 10)
    pad = (4 - (len(inner) + 2) % 4) % 4 + 4
    got = bench.send(5400, inner=inner, pad=pad, corrupt=1, racing=2)
    results.check("below with a bad pad shows the pad failure",
                  got.reason == 0x0D and got.alternatives == [0x0F],
                  repr(got))
    got = bench.send(0, racing=2)
    results.check("number 0 has no race", got.alternatives == [], repr(got))
    got = bench.send(5001, racing=2)
    results.check("old replay racing two commits",
                  got.reason == 0x0D and got.alternatives == [0x0C], repr(got))

    # The high half inferred before a racing commit differs
    bench = Bench(model, rng, 203, FLAG_ESN, lai=51, seq=(1 << 32) + 4)
    bench.verdict((1 << 32) + 6)
    wire = bench.wire((1 << 32) - 1018)
    got = bench.send(wire=wire, racing=1)
    results.check("inferred high half races a commit",
                  got.reason == 0x0E and got.seq == (2 << 32) - 1018
                  and got.alternatives == [0x0C], repr(got))
    got = bench.send(wire=wire)
    results.check("inferred high half without a race",
                  got.reason == 0x0E and got.alternatives == [], repr(got))

    # A failed first copy leaves the second free
    bench = Bench(model, rng, 202, seq=9)
    results.check("first copy forged", bench.verdict(10, flip=1) == (DROP, 0x0E))
    results.check("second copy accepted", bench.verdict(10) == (PROCESSED, 0))
    results.check("third copy replay", bench.verdict(10) == (DROP, 0x0C))


def test_trailer(model, results):
    """Pad, next header, inner length, ECN and dummy checks."""
    print("trailer checks")
    rng = random.Random(SEED + 2)
    model.init()
    tunnel = Bench(model, rng, 10, FLAG_TUNNEL, lai=1)
    transport = Bench(model, rng, 11, 0, lai=1)
    inner4 = random_inner(rng, 4, 37, 2)
    inner6 = random_inner(rng, 6, 50, 1)
    seq = [0]

    def run(bench, inner=None, **opts):
        seq[0] += 1
        return bench.verdict(seq[0], inner=inner, **opts)

    results.check("tunnel IPv4", run(tunnel, inner4) == (PROCESSED, 0))
    results.check("tunnel IPv6", run(tunnel, inner6) == (PROCESSED, 0))
    results.check("pad 0 to 255", all(
        run(tunnel, inner4, pad=p) == (PROCESSED, 0)
        for p in range((4 - (len(inner4) + 2) % 4) % 4, 256, 4)))
    results.check("pad byte wrong", run(tunnel, inner4, pad=9, corrupt=4)
                  == (DROP, 0x0F))
    results.check("last pad byte wrong", run(tunnel, inner4, pad=1, corrupt=0)
                  == (DROP, 0x0F))
    results.check("pad longer than the text",
                  run(tunnel, b"", pad=2, pad_field=3) == (DROP, 0x0F))
    results.check("pad fills the text", run(tunnel, b"", next_header=59,
                                            pad=2) == (DROP, 0x12))
    for next_header, wanted in ((4, 0), (41, 0x11), (59, 0x12), (6, 0x10),
                                (17, 0x10), (0, 0x10), (255, 0x10)):
        results.check("tunnel next header %d" % next_header,
                      run(tunnel, inner4, next_header=next_header)
                      == ((PROCESSED, 0) if wanted == 0 else (DROP, wanted)))
    results.check("tunnel IPv6 under 4", run(tunnel, inner6, next_header=4)
                  == (DROP, 0x11))
    for next_header, wanted in ((6, 0), (17, 0), (50, 0), (59, 0x12),
                                (4, 0x10), (41, 0x10)):
        packet = random_inner(rng, 4, 30)
        results.check("transport next header %d" % next_header,
                      run(transport, packet, next_header=next_header)
                      == ((PROCESSED, 0) if wanted == 0 else (DROP, wanted)))

    # Inner lengths
    def patched(packet, offset, value):
        return packet[:offset] + struct.pack("!H", value) + packet[offset + 2:]

    results.check("IPv4 total length long",
                  run(tunnel, patched(inner4, 2, len(inner4) + 1))
                  == (DROP, 0x11))
    results.check("IPv4 total length short",
                  run(tunnel, patched(inner4, 2, len(inner4) - 4))
                  == (DROP, 0x11))
    results.check("IPv6 payload length",
                  run(tunnel, patched(inner6, 4, len(inner6) - 39))
                  == (DROP, 0x11))
    results.check("fixed header cut", run(tunnel, inner4[:19]) == (DROP, 0x11))
    results.check("IPv6 header cut",
                  run(tunnel, inner6[:39], next_header=41) == (DROP, 0x11))
    results.check("IPv4 options inside pass",
                  run(tunnel, bytes(IP(src="1.2.3.4", dst="5.6.7.8",
                                       options=b"\x01\x01\x01\x00")
                                    / Raw(b"abc"))) == (PROCESSED, 0))
    results.check("20-byte inner IPv4",
                  run(tunnel, fix_ipv4(bytes(IP(proto=59, tos=2))))
                  == (PROCESSED, 0))

    # ECN combinations
    for outer_ecn in range(4):
        for inner_ecn in range(4):
            for packet in (random_inner(rng, 4, 20, inner_ecn),
                           random_inner(rng, 6, 20, inner_ecn)):
                seq[0] += 1
                got = tunnel.send(seq[0], inner=packet, outer_ecn=outer_ecn)
                ecn = decapsulated_ecn(outer_ecn, inner_ecn)
                name = "ECN outer %d inner %d v%d" % (outer_ecn, inner_ecn,
                                                     packet[0] >> 4)
                if ecn is None:
                    results.check(name, got.status == DROP
                                  and got.reason == 0x14, repr(got))
                    continue
                wanted = with_ecn(packet, ecn)
                results.check(name, got.out == wanted, got.out.hex())
                if packet[0] >> 4 == 4:
                    header = IP(got.out)
                    del header.chksum
                    results.check(name + " checksum",
                                  bytes(IP(bytes(header)))[:20]
                                  == got.out[:20])

    # Dummies commit and count
    before = struct.unpack_from("<QQ", model.ctx_image(10), OFFSET_BYTES)
    seq[0] += 1
    number = seq[0]
    wire = tunnel.wire(number, inner=rand_bytes(rng, 33), next_header=59,
                       pad=1)
    got = tunnel.send(wire=wire)
    results.check("dummy dropped after commit", got.status == DROP
                  and got.reason == 0x12 and got.info[2] == 1, repr(got))
    after = struct.unpack_from("<QQ", model.ctx_image(10), OFFSET_BYTES)
    results.check("dummy counted", after == (before[0] + len(wire),
                                             before[1] + 1), str(after))
    results.check("dummy number taken", tunnel.verdict(number)
                  == (DROP, 0x0C))
    results.check("trailer failures are not counted", struct.unpack_from(
        "<QQ", model.ctx_image(10), OFFSET_BYTES) == after)

    # A dummy ignores the inner checks
    results.check("dummy skips the inner checks",
                  run(tunnel, inner4[:10], next_header=59, outer_ecn=3)
                  == (DROP, 0x12))

    # Transport output and the NAT adjustment
    bench = Bench(model, rng, 12, FLAG_UDP, lai=2, adjust=0x1234)
    for next_header, size, field in ((6, 40, 16), (6, 17, None),
                                     (6, 18, 16), (17, 8, 6), (17, 7, None),
                                     (50, 30, None)):
        packet = bytearray(random_inner(rng, 4, 0)[:20]) + \
            rand_bytes(rng, size)
        packet[9] = next_header
        packet = fix_ipv4(packet)
        seq[0] += 1
        got = bench.send(seq[0], inner=packet)
        wanted = bytearray(packet)
        if field is not None:
            check = struct.unpack_from("!H", packet, 20 + field)[0]
            struct.pack_into("!H", wanted, 20 + field,
                             ones_add(check, 0x1234) & 0xFFFF)
        results.check("NAT next header %d size %d" % (next_header, size),
                      got.out == bytes(wanted), got.out.hex())
    packet = bytearray(bytes(IP(src="1.1.1.1", dst="2.2.2.2") /
                             UDP(sport=1, dport=2) / Raw(b"12345")))
    packet[26:28] = b"\0\0"
    seq[0] += 1
    got = bench.send(seq[0], inner=bytes(packet))
    results.check("NAT leaves a zero UDP checksum", got.out == bytes(packet))
    bench6 = Bench(model, rng, 13, FLAG_UDP | FLAG_OUTER_V6, lai=2,
                   adjust=0xFFFF)
    packet = random_inner(rng, 6, 100)
    got = bench6.send(1, inner=packet)
    results.check("NAT adjustment 0xFFFF leaves the checksum",
                  got.out == packet, got.out.hex())


def test_classify(model, results):
    """Parser verdicts, bypass rules and ESP framing."""
    print("classification")
    rng = random.Random(SEED + 3)
    model.init()
    bench = Bench(model, rng, 20, FLAG_UDP, lai=3)
    v4 = IP(src="192.0.2.1", dst="198.51.100.2")
    v6 = IPv6(src="2001:db8::1", dst="2001:db8::2")
    bypass = [
        ("IKE marker", v4 / UDP(dport=4500) / Raw(b"\0\0\0\0" + b"x" * 30)),
        ("NAT keepalive", v4 / UDP(sport=4500, dport=4500) / Raw(b"\xff")),
        ("three bytes", v6 / UDP(dport=4500) / Raw(b"\x01\x02\x03")),
        ("empty UDP", v6 / UDP(dport=4500)),
        ("other port", v4 / UDP(dport=4501) / Raw(b"\x01" * 40)),
        ("source port 4500", v4 / UDP(sport=4500, dport=53) / Raw(b"a" * 9)),
        ("TCP", v4 / TCP() / Raw(b"a" * 9)),
        ("ICMP", v4 / ICMP()),
        ("IPv6 TCP", v6 / TCP()),
        ("IPv6 no next header", IPv6(nh=59)),
        ("AH", IP(proto=51) / Raw(b"\0" * 40)),
        ("UDP header cut", bytes(IP(proto=17) / Raw(b"\x11\x94\x11\x94"))),
    ]
    for ordinal, (name, packet) in enumerate(bypass):
        wire = bytes(packet)
        got = model.packet(3, ordinal, wire)
        results.check("bypass " + name, got.status == BYPASS and got.rec == 0
                      and got.out == wire and got.info[4] == 1, repr(got))

    # Move the UDP port
    wire = bench.wire(1)
    results.check("UDP ESP", model.packet(3, 0, wire).status == PROCESSED)
    model.udp_port(4501)
    results.check("UDP ESP on the old port bypasses",
                  model.packet(3, 0, wire).status == BYPASS)
    wire = bench.wire(2, dport=4501)
    results.check("UDP ESP on the new port",
                  model.packet(3, 0, wire).status == PROCESSED)
    model.udp_port(4500)

    # ESP framing
    def framing(name, wire):
        got = model.packet(3, 77, wire)
        results.check(name, got.status == DROP and got.rec ==
                      record_word(1, 0x01, 0, 77, len(wire)), repr(got))

    wire = bytearray(bench.wire(3))
    struct.pack_into("!H", wire, 24, len(wire) - 19)
    framing("UDP length long", bytes(wire))
    plain = Bench(model, rng, 21, 0, lai=3)
    good = plain.wire(1, inner=random_inner(rng, 4, 10))
    for cut in (1, 2, 3, 5, len(good) - 24, len(good) - 20):
        short = bytearray(good[:len(good) - cut])
        struct.pack_into("!H", short, 2, len(short))
        ip_header = IP(bytes(short))
        del ip_header.chksum
        framing("ESP cut by %d" % cut, bytes(IP(bytes(ip_header))))
    header = bytes(IP(src="1.1.1.1", dst="2.2.2.2", proto=50))
    for size in (0, 8, 31, 35):
        wire = bytearray(header + rand_bytes(rng, size))
        struct.pack_into("!H", wire, 2, len(wire))
        framing("ESP of %d bytes" % size, bytes(IP(bytes(wire))))
    wire = bytearray(header + rand_bytes(rng, 36))
    struct.pack_into("!H", wire, 2, len(wire))
    got = model.packet(3, 78, bytes(IP(bytes(wire))))
    results.check("four-byte ciphertext reaches the lookup",
                  got.status == DROP and got.reason == 0x06, repr(got))

    # Parser reasons come first, with SA 0
    fragment = bytes(IP(src="1.0.0.1", dst="1.0.0.2", flags="MF", proto=50)
                     / Raw(bytes(40)))
    options = bytes(IP(src="1.0.0.1", dst="1.0.0.2", proto=50,
                       options=b"\x01\x01\x01\x00") / Raw(bytes(40)))
    extension = bytes(IPv6(nh=0) / Raw(bytes(48)))
    cases = [
        ("fragment", fragment, EXCEPTION, 2, 0x03),
        ("options", options, EXCEPTION, 2, 0x04),
        ("extension header", extension, EXCEPTION, 2, 0x05),
        ("version 5", b"\x55" + good[1:], DROP, 1, 0x01),
        ("IPv4 length", good[:2] + b"\0\x50" + good[4:], DROP, 1, 0x01),
    ]
    for name, wire, status, kind, reason in cases:
        got = model.packet(3, 9, wire)
        results.check("parser " + name, got.status == status and got.rec ==
                      record_word(kind, reason, 0, 9, len(wire)), repr(got))
        if status == EXCEPTION:
            results.check("parser %s unchanged" % name, got.out == wire)
    got = model.packet(3, 10, good + bytes(9300), length=len(good) + 9300)
    results.check("oversize", got.rec == record_word(1, 0x02, 0, 10, 9216))


def test_table(model, results):
    """SA table insert, delete, set choice and lookups."""
    print("SA table")
    rng = random.Random(SEED + 4)
    model.init()
    for _ in range(200):
        spi = rng.randrange(1 << 32)
        lai = rng.randrange(256)
        if model.table_set(spi, lai) != table_set(spi, lai):
            results.check("set hash", False, "spi 0x%08x lai %d" % (spi, lai))
            break
    else:
        results.check("set hash", True)

    # Fill one set
    spis = [x | x << 10 for x in range(5)]
    sets = {model.table_set(spi, 0) for spi in spis}
    results.check("five keys in one set", len(sets) == 1, str(sets))
    statuses = [model.insert(spi, 0, 40 + i) for i, spi in enumerate(spis)]
    results.check("fifth insert finds the set full",
                  statuses == [0, 0, 0, 0, 0x02], str(statuses))
    results.check("insert of a present key",
                  model.insert(spis[1], 0, 99) == 0x05)
    results.check("present key keeps its SA",
                  model.lib.skm_ing_lkp_find(to_int(spis[1]), 0) == 41)
    results.check("delete of a missing key", model.delete(spis[4], 0) == 0x03)
    results.check("delete", model.delete(spis[2], 0) == 0)
    results.check("insert into the freed way",
                  model.insert(spis[4], 0, 44) == 0)
    results.check("delete twice", model.delete(spis[2], 0) == 0x03)

    # Lookups by SPI and LAI
    bench = Bench(model, rng, 50, lai=9)
    wire = bench.wire(1)
    results.check("hit", model.packet(9, 1, wire).status == PROCESSED)
    got = model.packet(8, 2, wire)
    results.check("other LAI misses", got.status == DROP
                  and got.rec == record_word(1, 0x06, 0, 2, len(wire)))
    got = model.packet(9, 3, bench.wire(2), lookup=-2)
    results.check("forced miss", got.reason == 0x06)
    model.delete(bench.ctx.spi, 9)
    got = model.packet(9, 4, bench.wire(3))
    results.check("miss after delete", got.reason == 0x06)
    got = model.packet(9, 5, bench.wire(4), lookup=50)
    results.check("forced hit", got.status == PROCESSED and got.seq == 4)
    model.reset()
    results.check("reset clears the table",
                  model.lib.skm_ing_lkp_find(to_int(spis[0]), 0) == -1)


def test_sa_state(model, results):
    """SA checks, the CHECKED_OUT rule, lifetimes and write-back."""
    print("SA state")
    rng = random.Random(SEED + 5)
    model.init()

    # Check order of the SA checks
    for sa, flags, reason, name in (
            (60, 0, 0x07, "VALID clear"),
            (61, FLAG_VALID, 0x07, "egress context"),
            (62, INGRESS | FLAG_CBC, 0x01, "CBC SA with GCM framing")):
        ctx = Context(flags=flags, spi=0x6000 + sa, key=bytes(32))
        model.sync(sa, ctx.pack())
        model.install(sa)
        model.insert(ctx.spi, 1, sa)
        esp = Context(flags=INGRESS, spi=ctx.spi, key=bytes(32))
        wire = model.encap(esp.pack(), random_inner(rng, 4, 10), 1, bytes(8),
                           b"")
        got = model.packet(1, 0, wire)
        results.check(name, got.status == DROP and got.rec ==
                      record_word(1, reason, sa, 0, len(wire)), repr(got))
    bench = Bench(model, rng, 63, install=False)
    results.check("not installed", bench.verdict(1) == (DROP, 0x08))
    model.install(63)
    results.check("installed", bench.verdict(1) == (PROCESSED, 0))
    model.fault(63)
    results.check("faulted", bench.verdict(2) == (DROP, 0x09))
    model.uninstall(63)
    results.check("faulted and uninstalled", bench.verdict(2) == (DROP, 0x09))

    # A fetch that finds CHECKED_OUT set faults the SA once
    bench = Bench(model, rng, 64, seq=10, state=STATE_CHECKED_OUT)
    got = bench.send(11)
    results.check("checked out faults", got.status == DROP
                  and got.reason == 0x09 and got.events ==
                  [event_word(3, 64)], repr(got))
    got = bench.send(12)
    results.check("one fault event", got.reason == 0x09 and not got.events)
    model.install(64)
    results.check("install keeps the refusal", bench.verdict(12)
                  == (DROP, 0x09))
    bench.ctx.state = 0
    model.sync(64, bench.ctx.pack())
    model.install(64)
    results.check("fresh context accepted", bench.verdict(12)
                  == (PROCESSED, 0))

    # Reinstall after uninstall continues the window
    model.uninstall(64)
    image = model.ctx_image(64)
    results.check("uninstall clears CHECKED_OUT", struct.unpack_from(
        "<I", image, OFFSET_STATE)[0] == 0)
    model.install(64)
    results.check("window kept across uninstall", bench.verdict(12)
                  == (DROP, 0x0C))

    # Reinstall while cached drops the line, and the next fetch faults
    model.install(64)
    results.check("install over a cached line faults the next fetch",
                  bench.verdict(13) == (DROP, 0x09))

    # Lifetimes
    bench = Bench(model, rng, 65, soft_pkts=2, hard_pkts=4)
    got = [bench.send(n) for n in range(1, 7)]
    results.check("packet limits", [(g.status, g.reason) for g in got] ==
                  [(1, 0)] * 4 + [(0, 0x0B)] * 2, str(got))
    results.check("soft event at the second commit",
                  [g.events for g in got] == [[], [event_word(1, 65)], [], [],
                                              [event_word(2, 65)], []])
    bench = Bench(model, rng, 66)
    inner = random_inner(rng, 4, 50)
    size = len(bench.wire(1, inner=inner))
    bench.ctx.soft_bytes = size + 1
    bench.ctx.hard_bytes = 2 * size
    model.sync(66, bench.ctx.pack())
    model.install(66)
    got = [bench.send(1, inner=inner), bench.send(2, inner=inner, flip=1),
           bench.send(2, inner=inner), bench.send(3, inner=inner),
           bench.send(4, inner=inner)]
    results.check("byte limits", [(g.status, g.reason) for g in got] ==
                  [(1, 0), (0, 0x0E), (1, 0), (0, 0x0B), (0, 0x0B)], str(got))
    results.check("byte events", [g.events for g in got] ==
                  [[], [], [event_word(1, 66)], [event_word(2, 66)], []])
    image = model.ctx_image(66)
    results.check("counts", struct.unpack_from("<QQ", image, OFFSET_BYTES)
                  == (2 * size, 2))
    results.check("expiry flags", struct.unpack_from("<I", image, OFFSET_STATE)
                  [0] == STATE_SOFT_EXPIRED | STATE_HARD_EXPIRED)
    bench = Bench(model, rng, 67, hard_pkts=1, pkt_count=1,
                  state=STATE_HARD_EXPIRED)
    got = bench.send(1)
    results.check("hard flag already set", got.reason == 0x0B
                  and not got.events)

    # Write-back image and window layout
    bench = Bench(model, rng, 68, seq=100, byte_count=7, pkt_count=3)
    for number in (101, 103, 90, 100):
        bench.verdict(number)
    model.uninstall(68)
    image = model.ctx_image(68)
    seq, _, count_bytes, pkts, state = struct.unpack_from("<QQQQI", image,
                                                          OFFSET_SEQ)
    window = int.from_bytes(image[0x100:0x180], "little")
    results.check("write-back top and counts", seq == 103 and pkts == 7
                  and state == 0, str((seq, pkts, state)))
    results.check("window bits", window == (1 << 0) | (1 << 2) | (1 << 3) |
                  (1 << 13), bin(window))
    results.check("image compare", model.ctx_compare(68, image) == -1)
    changed = bytearray(image)
    changed[0xC8] ^= 0xFF
    results.check("LEASE is skipped", model.ctx_compare(68, changed) == -1)
    changed[0x100 + 1] ^= 0x01
    results.check("window byte compared",
                  model.ctx_compare(68, changed) == 0x101)
    model.install(68)
    results.check("refetched window", bench.verdict(90) == (DROP, 0x0C)
                  and bench.verdict(91) == (PROCESSED, 0))

    # Flush writes the write-back image with CHECKED_OUT set and keeps the line
    bench = Bench(model, rng, 69, seq=200, pkt_count=1)
    for number in (201, 205):
        bench.verdict(number)
    status, image = model.flush_image(69)
    seq, _, _, pkts, state = struct.unpack_from("<QQQQI", image, OFFSET_SEQ)
    window = int.from_bytes(image[0x100:0x180], "little")
    results.check("flush image top, counts and state", status == 0
                  and seq == 205 and pkts == 3 and state == STATE_CHECKED_OUT,
                  str((status, seq, pkts, state)))
    results.check("flush image window", window == (1 << 0) | (1 << 4),
                  bin(window))
    results.check("flush keeps the line", model.flush(69) == 0
                  and bench.verdict(206) == (PROCESSED, 0)
                  and bench.verdict(201) == (DROP, 0x0C))
    model.fault(69)
    results.check("flush of a faulted SA", model.flush_image(69)[0] == 0x04)

    # Reset
    model.reset()
    results.check("reset clears installed", bench.verdict(104)
                  == (DROP, 0x06))


def udp_inner(rng, version, length, ecn=2):
    """UDP packet of exactly length bytes."""
    head = 48 if version == 6 else 28
    if version == 6:
        header = IPv6(src="2001:db8::%x" % rng.randrange(1, 65536),
                      dst="2001:db8:1::%x" % rng.randrange(1, 65536),
                      tc=rng.randrange(64) << 2 | ecn)
    else:
        header = IP(src="10.9.%d.%d" % (rng.randrange(256), rng.randrange(256)),
                    dst="10.8.0.1", tos=rng.randrange(64) << 2 | ecn)
    upper = UDP(sport=rng.randrange(1024, 65536), dport=53)
    return bytes(header / upper / Raw(rand_bytes(rng, length - head)))


def cut_wire(wire, udp, count, keep=None):
    """Remove count bytes before the ICV, or keep only the ESP header and IV
    when keep is given, and fix the lengths."""
    if keep is not None:
        return relength(wire[:keep] + wire[-16:], udp)
    return relength(wire[:-16 - count] + wire[-16:], udp)


def test_cbc(model, results, count):
    """CBC SAs: scapy's packets through the model and back, lengths, pad
    lengths, ICV failures, ordering groups and an invalidate with new keys."""
    print("CBC: %d packets each way" % count)
    rng = random.Random(SEED + 7)
    model.init()
    sas = {}
    for number in range(32):
        flags = FLAG_CBC
        for bit, flag in enumerate((FLAG_TUNNEL, FLAG_OUTER_V6, FLAG_UDP,
                                    FLAG_ESN, FLAG_KEY256)):
            if number >> bit & 1:
                flags |= flag
        top = rng.choice([0, 9, rng.randrange(1 << 31)])
        if flags & FLAG_ESN:
            top = rng.choice([(1 << 32) - 3, rng.randrange(1 << 40)])
        ctx = make_ctx(rng, flags, seq=top)
        if not ctx.has(FLAG_TUNNEL) and ctx.has(FLAG_UDP):
            ctx.adjust = rng.randrange(1 << 16)
        sa_index = 300 + 7 * number
        lai = rng.randrange(256)
        results.check("CBC insert sa %d" % sa_index,
                      add_sa(model, sa_index, ctx, lai) == 0)
        sas[sa_index] = [ctx, lai, top]

    # Decrypt scapy's packets
    for ordinal in range(count):
        sa_index = rng.choice(list(sas))
        ctx, lai, top = sas[sa_index]
        seq = top + 1
        sas[sa_index][2] = seq
        tunnel_header = None
        version = 6 if ctx.has(FLAG_OUTER_V6) else 4
        if ctx.has(FLAG_TUNNEL):
            tunnel_header = random_outer(rng, version == 6, rng.randrange(3))
            version = None
        packet = random_inner(rng, version)
        wire = scapy_encrypt(ctx, packet, seq, rand_bytes(rng, CBC_BLOCK),
                             tunnel_header, rng.randrange(1024, 65536))
        if ctx.has(FLAG_UDP) and wire[0] >> 4 == 6:
            rebuilt = IPv6(wire[:40]) / UDP(wire[40:48]) / Raw(wire[48:])
            del rebuilt[UDP].chksum
            wire = bytes(rebuilt)
        got = model.packet(lai, ordinal & 0xFFFF, wire)
        name = "CBC scapy ordinal %d sa %d flags 0x%03x len %d" % (
            ordinal, sa_index, ctx.flags, len(wire))
        if not results.check(name, got.status == PROCESSED and got.rec == 0
                             and got.seq == seq and got.sa == sa_index
                             and got.info[7] == 1, repr(got)):
            continue
        plain = scapy_decrypt(ctx, wire, seq)
        wanted = expected_delivery(ctx, wire, plain)
        results.check(name + " bytes", got.out == wanted,
                      "len %d vs %d" % (len(got.out), len(wanted or b"")))

    # Let scapy decrypt the testbench's encapsulation
    for number in range(count):
        sa_index = rng.choice(list(sas))
        ctx, lai, top = sas[sa_index]
        seq = rng.randrange(1, 1 << (64 if ctx.has(FLAG_ESN) else 32))
        outer = b""
        if ctx.has(FLAG_TUNNEL):
            outer = random_outer(rng, ctx.has(FLAG_OUTER_V6), 0).build()
            packet = random_inner(rng)
        else:
            packet = random_inner(rng, 6 if ctx.has(FLAG_OUTER_V6) else 4)
        wire = model.encap(ctx.pack(), packet, seq, rand_bytes(rng, CBC_BLOCK),
                           outer, sport=rng.randrange(65536))
        plain = scapy_decrypt(ctx, wire, seq)
        name = "CBC encap %d sa %d flags 0x%03x" % (number, sa_index,
                                                    ctx.flags)
        if ctx.has(FLAG_TUNNEL):
            results.check(name, plain == packet)
        else:
            results.check(name, plain is not None and
                          plain[header_length(plain):] ==
                          packet[header_length(packet):])
        results.check(name + " icv", model.icv_ok(ctx.pack(), wire, seq) == 1
                      and cbc_open(ctx, wire, seq)[0])
        if ctx.has(FLAG_ESN):
            results.check(name + " icv needs the high half",
                          model.icv_ok(ctx.pack(), wire, seq ^ (1 << 32))
                          == 0)

    # Every pad length, in both modes
    tunnel = Bench(model, rng, 20, FLAG_CBC | FLAG_TUNNEL, lai=2)
    transport = Bench(model, rng, 21, FLAG_CBC | FLAG_KEY256, lai=2)
    seq = 0
    failed = []
    for pad in range(256):
        for bench in (tunnel, transport):
            version = rng.choice([4, 6]) if bench is tunnel else 4
            floor = (48 if version == 6 else 28) if bench is tunnel else 8
            length = floor + (-(floor + pad + 2) % CBC_BLOCK)
            if bench is transport:
                length += 20
            seq += 1
            got = bench.send(seq, inner=udp_inner(rng, version, length),
                             pad=pad)
            if got.status != PROCESSED:
                failed.append((pad, repr(got)))
    results.check("CBC pad lengths 0 to 255", not failed, str(failed[:3]))
    results.check("CBC pad not aligned to a block is refused",
                  tunnel.wire(seq + 1, inner=udp_inner(rng, 4, 40), pad=4)
                  is None)
    inner = udp_inner(rng, 4, 60)
    got = tunnel.send(seq + 1, inner=inner, pad=18, corrupt=17)
    results.check("CBC last pad byte wrong", (got.status, got.reason)
                  == (DROP, 0x0F) and got.after == [0x0F], repr(got))
    results.check("CBC single block", tunnel.verdict(
        seq + 1, inner=rand_bytes(rng, 14), next_header=59, pad=0)
        == (DROP, 0x12))

    # Ciphertext lengths, with the SA index in the record
    seq = 600
    for bench in (tunnel, transport):
        wire = bench.wire(seq + 1)
        udp = bench.ctx.has(FLAG_UDP)
        offset = header_length(wire) + (8 if udp else 0)
        cases = [("%d bytes short" % cut, cut_wire(wire, udp, cut), 0x01,
                  bench.sa) for cut in (4, 8, 12)]
        cases.append(("no ciphertext", cut_wire(wire, udp, 0, offset + 24),
                      0x01, bench.sa))
        cases.append(("2 bytes short", cut_wire(wire, udp, 2), 0x01, 0))
        cases.append(("a block short", cut_wire(wire, udp, 16), 0x0E,
                      bench.sa))
        for name, cut, reason, record_sa in cases:
            bench.ordinal += 1
            got = model.packet(bench.lai, bench.ordinal, cut)
            results.check("CBC %s" % name, got.status == DROP and got.rec ==
                          record_word(1, reason, record_sa, bench.ordinal,
                                      len(cut)), repr(got))
        results.check("CBC length drop made before decryption",
                      model.packet(bench.lai, 1, cases[0][1]).before
                      == [0x01])
        results.check("CBC lengths leave the window",
                      bench.verdict(seq + 1) == (PROCESSED, 0))

    # Check order: not installed, then the length, then the hard lifetime
    bench = Bench(model, rng, 22, FLAG_CBC, lai=3, install=False)
    wire = bench.wire(1)
    short = cut_wire(wire, False, 4)
    results.check("CBC not installed before the length",
                  model.packet(3, 1, short).reason == 0x08)
    bench = Bench(model, rng, 23, FLAG_CBC, lai=3, hard_pkts=1, pkt_count=1)
    wire = bench.wire(1)
    results.check("CBC length before the hard lifetime",
                  model.packet(3, 1, cut_wire(wire, False, 4)).reason == 0x01
                  and model.packet(3, 2, wire).reason == 0x0B)

    # ICV failures, replays and their ordering groups
    bench = Bench(model, rng, 24, FLAG_CBC | FLAG_ESN | FLAG_TUNNEL, lai=4,
                  seq=(1 << 32) - 2)
    got = bench.send((1 << 32) - 1, flip=1)
    results.check("CBC ICV bit 127", got.reason == 0x0E
                  and got.after == [0x0E] and got.before == [], repr(got))
    wire = bytearray(bench.wire((1 << 32) - 1))
    wire[-16] ^= 0x80
    got = bench.send(wire=bytes(wire))
    results.check("CBC ICV bit 0", got.reason == 0x0E, repr(got))
    got = bench.send((1 << 32) + 1, aad_high=0)
    results.check("CBC forged high half", got.reason == 0x0E
                  and got.seq == (1 << 32) + 1, repr(got))
    results.check("CBC across 2^32", bench.verdict((1 << 32) - 1)
                  == (PROCESSED, 0) and bench.verdict(1 << 32)
                  == (PROCESSED, 0) and model.top(24) == 1 << 32)
    got = bench.send(1 << 32)
    results.check("CBC replay before decryption", got.reason == 0x0C
                  and got.before == [0x0C] and got.after == [], repr(got))
    got = bench.send(1 << 32, racing=1)
    results.check("CBC replay racing its original", got.reason == 0x0C
                  and got.before == [0x0C] and got.after == [0x0C],
                  repr(got))
    got = bench.send((1 << 32) + 1, next_header=59)
    results.check("CBC dummy after decryption", got.reason == 0x12
                  and got.after == [0x12], repr(got))
    gcm = Bench(model, rng, 25, FLAG_TUNNEL, lai=4)
    got = gcm.send(1)
    results.check("GCM SA not marked CBC", got.info[7] == 0, repr(got))

    # An invalidate writes back, and new keys apply from the next fetch
    bench = Bench(model, rng, 26, FLAG_CBC | FLAG_TUNNEL | FLAG_KEY256,
                  lai=5, seq=40)
    old = [bench.wire(number) for number in (41, 42, 43)]
    for wire in old:
        bench.send(wire=wire)
    model.invalidate(26)
    image = model.ctx_image(26)
    fresh = Context.parse(image)
    results.check("CBC invalidate writes back", fresh.seq == 43
                  and fresh.state & STATE_CHECKED_OUT == 0
                  and fresh.window[0] == 0x07, str((fresh.seq, fresh.state)))
    fresh.key = rand_bytes(rng, 32)
    fresh.hmac_key = rand_bytes(rng, 32)
    fresh.flags &= ~FLAG_KEY256
    model.sync(26, fresh.pack())
    stale = bench.wire(44)
    bench.ctx = fresh
    results.check("CBC new key after invalidate",
                  bench.verdict(45) == (PROCESSED, 0))
    results.check("CBC old key after invalidate",
                  bench.send(wire=stale).reason == 0x0E)
    results.check("CBC old number after invalidate",
                  bench.verdict(42) == (DROP, 0x0C))


def test_cases(model, results, work):
    """The committed scapy cases regenerate, decrypt and match the model."""
    print("ingress cases")
    done = subprocess.run([sys.executable,
                           os.path.join(SCRIPTS, "gen_ingress.py"),
                           "--out", work], capture_output=True, text=True)
    results.check("gen_ingress runs", done.returncode == 0, done.stdout[-300:])
    for name in ("ingress_gcm.txt", "ingress_cbc.txt"):
        committed = os.path.join(HERE, "..", "tests", "cases", name)
        fresh = os.path.join(work, name)
        with open(committed) as left, open(fresh) as right:
            results.check("committed %s is current" % name,
                          left.read() == right.read())
        check_case_file(model, results, committed)


def check_case_file(model, results, path):
    with open(path) as cases:
        lines = cases.read().splitlines()
    results.check("cases name their generator",
                  lines[0].startswith("# Generated by dv/scripts/gen_ingress"))
    model.init()
    contexts = {}
    counts = {}
    for line in lines:
        fields = line.split()
        if not fields or fields[0] == "#":
            continue
        if fields[0] == "sa":
            sa_index, lai = int(fields[1]), int(fields[2])
            image = bytes.fromhex(fields[3])
            contexts[sa_index] = Context.parse(image)
            model.sync(sa_index, image)
            model.install(sa_index)
            results.check("case insert sa %d" % sa_index,
                          model.insert(contexts[sa_index].spi, lai,
                                       sa_index) == 0)
            continue
        ordinal, lai, sa_index = int(fields[1]), int(fields[2]), \
            int(fields[3])
        expect, seq, wire = fields[4], int(fields[5]), bytes.fromhex(fields[6])
        counts[expect] = counts.get(expect, 0) + 1
        name = "case ordinal %d sa %d %s" % (ordinal, sa_index, expect)
        got = model.packet(lai, ordinal, wire)
        if expect == "bypass":
            results.check(name, got.status == BYPASS and got.out == wire)
            continue
        if expect == "deliver":
            wanted = bytes.fromhex(fields[7])
            results.check(name + " model", got.status == PROCESSED
                          and got.out == wanted and got.seq == seq, repr(got))
        else:
            reason = int(expect.split(":")[1], 16)
            results.check(name + " model", got.status == DROP
                          and got.rec == record_word(1, reason, sa_index,
                                                     ordinal, len(wire)),
                          repr(got))
        ctx = contexts.get(got.sa)
        if ctx is None or expect == "drop:0x01":
            continue

        # Check the case itself with scapy
        if ctx.has(FLAG_UDP):
            header = header_length(wire)
            results.check(name + " UDP port", struct.unpack_from(
                "!H", wire, header + 2)[0] == 4500)
        if expect == "drop:0x0e":
            results.check(name + " tag fails with the inferred number",
                          scapy_decrypt(ctx, wire, got.seq) is None)
            continue
        plain = scapy_decrypt(ctx, wire, seq)
        if expect == "drop:0x0d":
            continue
        results.check(name + " tag verifies", plain is not None)
        if expect == "deliver" and plain is not None:
            results.check(name + " scapy agrees",
                          expected_delivery(ctx, wire, plain) == wanted)
    print("  %s: %s" % (os.path.basename(path), ", ".join(
        "%d %s" % (counts[key], key) for key in sorted(counts))))


def test_dpi_prototypes(results, work):
    """The SystemVerilog imports and the C header declare the same calls."""
    print("DPI-C prototypes")
    folder = os.path.join(work, "dpi")
    os.makedirs(folder, exist_ok=True)
    top = os.path.join(folder, "sk_ing_dpi_check.sv")
    with open(top, "w") as source:
        source.write("module sk_ing_dpi_check;\n"
                     "`include \"sk_tb_ing_dpi.svh\"\n"
                     "endmodule\n")
    include = "-I" + os.path.join(HERE, "..", "tb")
    try:
        lint = subprocess.run(["verilator", "--lint-only", "-Wall", include,
                               top], capture_output=True, text=True)
        build = subprocess.run(["verilator", "--cc", include, "--Mdir", folder,
                                top], capture_output=True, text=True)
        root = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"],
                              capture_output=True, text=True).stdout.strip()
    except OSError as error:
        results.check("verilator runs", False, str(error))
        return
    results.check("svh lints clean", lint.returncode == 0
                  and "%Warning" not in lint.stderr, lint.stderr[-300:])
    check = os.path.join(folder, "check.cc")
    with open(check, "w") as source:
        source.write("#include \"Vsk_ing_dpi_check__Dpi.h\"\n"
                     "#include \"sk_model_ing.h\"\n")
    done = subprocess.run(
        ["g++", "-std=c++17", "-fsyntax-only", "-I" + folder, "-I" + HERE,
         "-I" + os.path.join(root, "include"),
         "-I" + os.path.join(root, "include", "vltstd"), check],
        capture_output=True, text=True)
    results.check("svh and header agree",
                  build.returncode == 0 and done.returncode == 0,
                  (build.stderr + done.stderr)[-400:])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", required=True, help="model shared library")
    parser.add_argument("--work", required=True, help="build folder")
    parser.add_argument("--count", type=int, default=300,
                        help="random packets each way for the scapy compare")
    args = parser.parse_args()

    os.makedirs(args.work, exist_ok=True)
    model = Model(os.path.abspath(args.lib))
    results = Results()

    test_scapy(model, results, args.count)
    test_window(model, results)
    test_trailer(model, results)
    test_classify(model, results)
    test_table(model, results)
    test_sa_state(model, results)
    test_cbc(model, results, args.count)
    test_cases(model, results, args.work)
    test_dpi_prototypes(results, args.work)

    print("model-ing: %d passed, %d failed" % (results.passed, results.failed))
    return 1 if results.failed else 0


if __name__ == "__main__":
    sys.exit(main())
