#!/usr/bin/env python3
"""CBC/HMAC engine test vectors."""

import argparse
import hashlib
import hmac
import random
import struct

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

SHA_K = [
    0x428A2F98, 0x71374491, 0xB5C0FBCF, 0xE9B5DBA5, 0x3956C25B, 0x59F111F1, 0x923F82A4, 0xAB1C5ED5,
    0xD807AA98, 0x12835B01, 0x243185BE, 0x550C7DC3, 0x72BE5D74, 0x80DEB1FE, 0x9BDC06A7, 0xC19BF174,
    0xE49B69C1, 0xEFBE4786, 0x0FC19DC6, 0x240CA1CC, 0x2DE92C6F, 0x4A7484AA, 0x5CB0A9DC, 0x76F988DA,
    0x983E5152, 0xA831C66D, 0xB00327C8, 0xBF597FC7, 0xC6E00BF3, 0xD5A79147, 0x06CA6351, 0x14292967,
    0x27B70A85, 0x2E1B2138, 0x4D2C6DFC, 0x53380D13, 0x650A7354, 0x766A0ABB, 0x81C2C92E, 0x92722C85,
    0xA2BFE8A1, 0xA81A664B, 0xC24B8B70, 0xC76C51A3, 0xD192E819, 0xD6990624, 0xF40E3585, 0x106AA070,
    0x19A4C116, 0x1E376C08, 0x2748774C, 0x34B0BCB5, 0x391C0CB3, 0x4ED8AA4A, 0x5B9CCA4F, 0x682E6FF3,
    0x748F82EE, 0x78A5636F, 0x84C87814, 0x8CC70208, 0x90BEFFFA, 0xA4506CEB, 0xBEF9A3F7, 0xC67178F2,
]
SHA_IV = [0x6A09E667, 0xBB67AE85, 0x3C6EF372, 0xA54FF53A, 0x510E527F, 0x9B05688C, 0x1F83D9AB, 0x5BE0CD19]
MASK = 0xFFFFFFFF

# Performance jobs: 1,500-byte packets carry 94 text blocks
PERF_BLOCKS = 94
PERF_JOBS = 10


def rotr(value, count):
    return ((value >> count) | (value << (32 - count))) & MASK


def sha256_compress(state, block):
    """One SHA-256 compression (FIPS 180-4 section 6.2.2)."""
    w = list(struct.unpack(">16I", block))
    for t in range(16, 64):
        s0 = rotr(w[t - 15], 7) ^ rotr(w[t - 15], 18) ^ (w[t - 15] >> 3)
        s1 = rotr(w[t - 2], 17) ^ rotr(w[t - 2], 19) ^ (w[t - 2] >> 10)
        w.append((w[t - 16] + s0 + w[t - 7] + s1) & MASK)
    a, b, c, d, e, f, g, h = state
    for t in range(64):
        t1 = (h + (rotr(e, 6) ^ rotr(e, 11) ^ rotr(e, 25)) + ((e & f) ^ (~e & g)) + SHA_K[t] + w[t]) & MASK
        t2 = ((rotr(a, 2) ^ rotr(a, 13) ^ rotr(a, 22)) + ((a & b) ^ (a & c) ^ (b & c))) & MASK
        a, b, c, d, e, f, g, h = (t1 + t2) & MASK, a, b, c, (d + t1) & MASK, e, f, g
    return [(x + y) & MASK for x, y in zip(state, (a, b, c, d, e, f, g, h))]


def pad_state(key, pad_byte):
    """Chaining state after the first HMAC block (RFC 2104)."""
    block = bytes(byte ^ pad_byte for byte in key.ljust(64, b"\0"))
    return sha256_compress(SHA_IV, block)


def check_pad_states(rng):
    """HMAC from the pad states must match the library's HMAC."""
    key = rng.randbytes(32)
    message = rng.randbytes(100)
    padded = message + b"\x80" + bytes((55 - (64 + len(message))) % 64)
    padded += struct.pack(">Q", 8 * (64 + len(message)))
    inner = pad_state(key, 0x36)
    for index in range(0, len(padded), 64):
        inner = sha256_compress(inner, padded[index:index + 64])
    outer_block = struct.pack(">8I", *inner) + b"\x80" + bytes(23) + struct.pack(">Q", 768)
    outer = sha256_compress(pad_state(key, 0x5C), outer_block)
    if struct.pack(">8I", *outer) != hmac.new(key, message, hashlib.sha256).digest():
        raise SystemExit("cbheng: pad-state HMAC disagrees with hmac")


def words_hex(words):
    return "".join(f"{word:08x}" for word in words)


SBOX = []


def build_sbox():
    """AES S-box from the field inverse and the affine map (FIPS 197 section 5.1.1)."""
    def mul(a, b):
        product = 0
        while b:
            if b & 1:
                product ^= a
            a = ((a << 1) ^ (0x1B if a & 0x80 else 0)) & 0xFF
            b >>= 1
        return product

    for value in range(256):
        inverse = next((c for c in range(1, 256) if mul(value, c) == 1), 0)
        result = 0x63
        for bit in range(8):
            parity = 0
            for shift in (0, 4, 5, 6, 7):
                parity ^= (inverse >> ((bit + shift) % 8)) & 1
            result ^= parity << bit
        SBOX.append(result)


def expand_key(key):
    """AES round keys (FIPS 197 section 5.2), each as 16 bytes."""
    nk = len(key) // 4
    rounds = nk + 6
    words = [list(key[4 * i:4 * i + 4]) for i in range(nk)]
    rcon = 1
    for i in range(nk, 4 * (rounds + 1)):
        temp = list(words[i - 1])
        if i % nk == 0:
            temp = [SBOX[x] for x in temp[1:] + temp[:1]]
            temp[0] ^= rcon
            rcon = ((rcon << 1) ^ (0x1B if rcon & 0x80 else 0)) & 0xFF
        elif nk > 6 and i % nk == 4:
            temp = [SBOX[x] for x in temp]
        words.append([x ^ y for x, y in zip(words[i - nk], temp)])
    return [bytes(sum(words[4 * r:4 * r + 4], [])) for r in range(rounds + 1)]


def stream_hex(data):
    """Bus value with byte 0 in the low bits."""
    return data[::-1].hex()


def aes_cbc(key, iv, data, encrypt):
    cipher = Cipher(algorithms.AES(key), modes.CBC(iv))
    engine = cipher.encryptor() if encrypt else cipher.decryptor()
    return engine.update(data) + engine.finalize()


def make_job(rng, direction, blocks, key256, esn, forged, tag, phase):
    key = rng.randbytes(32 if key256 else 16)
    auth_key = rng.randbytes(32)
    spi = rng.getrandbits(32)
    seq = rng.getrandbits(64) if esn else rng.getrandbits(32)
    # The job carries round keys 0 and 1, or the last two for the inverse cipher
    round_keys = expand_key(key)
    pair = round_keys[:2] if direction == 0 else round_keys[-2:]
    pair_hex = "".join(rk.hex() for rk in reversed(pair))

    if direction == 0:
        nonce = struct.pack(">QI", seq, spi) + bytes(4)
        iv = aes_cbc(key, bytes(16), nonce, True)
        text_in = rng.randbytes(16 * blocks)
        cipher_text = aes_cbc(key, iv, text_in, True)
        text_out = cipher_text
    else:
        iv = rng.randbytes(16)
        cipher_text = rng.randbytes(16 * blocks)
        text_in = cipher_text
        text_out = aes_cbc(key, iv, cipher_text, False)

    message = struct.pack(">II", spi, seq & MASK) + iv + cipher_text
    if esn:
        message += struct.pack(">I", seq >> 32)
    icv = hmac.new(auth_key, message, hashlib.sha256).digest()[:16]
    received = icv
    if direction == 1 and forged:
        flip = bytearray(icv)
        flip[rng.randrange(16)] ^= 1 << rng.randrange(8)
        received = bytes(flip)
    icv_ok = 1 if direction == 0 or not forged else 0

    lines = [
        f"job {phase:x} {int(key256):x} {int(esn):x} {blocks:x} {tag:02x} {spi:08x} {seq:016x}",
        pair_hex,
        words_hex(pad_state(auth_key, 0x36)) + " " + words_hex(pad_state(auth_key, 0x5C)),
        f"{stream_hex(iv)} {stream_hex(received)} {stream_hex(icv)} {icv_ok:x}",
    ]
    for index in range(blocks):
        chunk = slice(16 * index, 16 * index + 16)
        lines.append(f"{stream_hex(text_in[chunk])} {stream_hex(text_out[chunk])}")
    return lines


def engine_vectors(rng, direction, jobs):
    lengths = [1, 2, 3, 4, 5, 576, 577, 94, 93, 95]
    lengths += [rng.randint(1, 577) for _ in range(jobs - len(lengths))]
    lines = []
    for number, blocks in enumerate(lengths):
        lines += make_job(rng, direction, blocks, rng.random() < 0.5, rng.random() < 0.5,
                          rng.random() < 0.3, number & 0xFF, 0)
    for phase, key256 in ((1, True), (2, False)):
        for number in range(PERF_JOBS):
            lines += make_job(rng, direction, PERF_BLOCKS, key256, False, False, number, phase)
    return lines


def sha_vectors(rng, count):
    lengths = [0, 1, 55, 56, 63, 64, 119, 120, 200]
    lengths += [rng.randint(0, 300) for _ in range(count - len(lengths))]
    lines = [f"{len(lengths):x}"]
    for length in lengths:
        message = rng.randbytes(length)
        padded = message + b"\x80" + bytes((55 - length) % 64) + struct.pack(">Q", 8 * length)
        lines.append(f"{len(padded) // 64:x}")
        lines += [padded[i:i + 64].hex() for i in range(0, len(padded), 64)]
        lines.append(hashlib.sha256(message).hexdigest())
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=40)
    parser.add_argument("--sha", help="SHA-256 block file")
    parser.add_argument("--egress", help="egress job file")
    parser.add_argument("--ingress", help="ingress job file")
    args = parser.parse_args()
    build_sbox()
    check_pad_states(random.Random(args.seed))

    outputs = ((args.sha, None), (args.egress, 0), (args.ingress, 1))
    for path, direction in outputs:
        if not path:
            continue
        rng = random.Random(args.seed * 16 + (3 if direction is None else direction))
        if direction is None:
            lines = sha_vectors(rng, 24)
        else:
            lines = engine_vectors(rng, direction, args.jobs)
        with open(path, "w", encoding="ascii") as handle:
            handle.write("\n".join(lines) + "\n")
        print(f"cbheng: wrote {path}")


if __name__ == "__main__":
    main()
