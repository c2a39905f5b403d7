#!/usr/bin/env python3
"""CBC pool test vectors from Python cryptography."""

import argparse
import random
import struct

from cryptography.hazmat.primitives import hashes, hmac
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
    return [(x + y) & MASK for x, y in zip(state, [a, b, c, d, e, f, g, h])]


def pad_state(key, pad):
    block = bytes(k ^ pad for k in key.ljust(64, b"\0"))
    words = sha256_compress(SHA_IV, block)
    return sum(word << (32 * (7 - i)) for i, word in enumerate(words))


def sbox_table():
    box = [0] * 256
    p = q = 1
    while True:
        p = (p ^ (p << 1) ^ (0x1B if p & 0x80 else 0)) & 0xFF
        q ^= q << 1
        q ^= q << 2
        q ^= q << 4
        q &= 0xFF
        if q & 0x80:
            q ^= 0x09
        rot = [((q << s) | (q >> (8 - s))) & 0xFF for s in range(1, 5)]
        box[p] = q ^ rot[0] ^ rot[1] ^ rot[2] ^ rot[3] ^ 0x63
        if p == 1:
            break
    box[0] = 0x63
    return box


SBOX = sbox_table()


def round_keys(key):
    """AES key expansion (FIPS 197 section 5.2), round key r in bits 128r up."""
    nk = len(key) // 4
    rounds = nk + 6
    words = [list(key[4 * i:4 * i + 4]) for i in range(nk)]
    rcon = 1
    for i in range(nk, 4 * (rounds + 1)):
        temp = list(words[i - 1])
        if i % nk == 0:
            temp = [SBOX[temp[1]] ^ rcon, SBOX[temp[2]], SBOX[temp[3]], SBOX[temp[0]]]
            rcon = (rcon << 1) ^ (0x11B if rcon & 0x80 else 0)
        elif nk > 6 and i % nk == 4:
            temp = [SBOX[x] for x in temp]
        words.append([x ^ y for x, y in zip(words[i - nk], temp)])
    bus = 0
    for r in range(rounds + 1):
        block = bytes(sum(words[4 * r:4 * r + 4], []))
        bus |= int.from_bytes(block, "big") << (128 * r)
    return bus


def key_pair(key, direction):
    """Round keys 0 and 1 for the cipher, the last two for the inverse cipher."""
    first = 0 if direction == 0 else len(key) // 4 + 5
    return (round_keys(key) >> (128 * first)) & ((1 << 256) - 1)


def beat_hex(data):
    return "%064x" % int.from_bytes(data.ljust(32, b"\0"), "little")


def make_packet(rng, direction, blocks, key256, esn, clear, forged, full_keep):
    key = rng.randbytes(32 if key256 else 16)
    hkey = rng.randbytes(32)
    spi = rng.getrandbits(32)
    seq = rng.getrandbits(64) if esn else rng.getrandbits(32)
    text = rng.randbytes(16 * blocks)
    nonce = struct.pack(">QI", seq, spi) + b"\0" * 4

    if direction == 0:
        iv = Cipher(algorithms.AES(key), modes.ECB()).encryptor().update(nonce)
        enc = Cipher(algorithms.AES(key), modes.CBC(iv)).encryptor()
        cipher = enc.update(text) + enc.finalize()
        plain = text
    else:
        iv = rng.randbytes(16)
        cipher = text
        dec = Cipher(algorithms.AES(key), modes.CBC(iv)).decryptor()
        plain = dec.update(text) + dec.finalize()

    mac = hmac.HMAC(hkey, hashes.SHA256())
    mac.update(struct.pack(">II", spi, seq & MASK) + iv + cipher)
    if esn:
        mac.update(struct.pack(">I", seq >> 32))
    icv = mac.finalize()[:16]
    icv_in = bytearray(icv)
    if direction != 0 and forged:
        icv_in[rng.randrange(16)] ^= 1 << rng.randrange(8)

    text_in = plain if direction == 0 else cipher
    text_out = cipher if direction == 0 else plain
    beats = (blocks + 1) // 2
    lines = [
        "P %d %d %d %d %08x %016x %d %d" % (key256, esn, clear, blocks, spi, seq, int(direction != 0 and forged),
                                            full_keep),
        "%064x" % key_pair(key, direction),
        "%064x%064x" % (pad_state(hkey, 0x5C), pad_state(hkey, 0x36)),
        iv.hex(),
        icv.hex(),
        bytes(icv_in).hex() if direction != 0 else "0" * 32,
    ]
    if clear:
        lines.append("%s %08x" % (beat_hex(rng.randbytes(32)), rng.choice([0x000FFFFF, 0xFFFFFFFF])))
    for b in range(beats):
        chunk = text_in[32 * b:32 * b + 32]
        # Fill the unused half of an odd last beat with noise
        lines.append(beat_hex(chunk + rng.randbytes(32 - len(chunk))))
    for b in range(beats):
        lines.append(beat_hex(text_out[32 * b:32 * b + 32]))
    return lines


def random_blocks(rng):
    pick = rng.randrange(100)
    if pick < 40:
        return rng.randint(1, 16)
    if pick < 80:
        return rng.randint(17, 200)
    return rng.randint(201, 576)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--direction", type=int, default=0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--mode", choices=["mixed", "aes256", "aes128"], default="mixed")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed * 2 + args.direction)
    lines = []
    for n in range(args.count):
        if args.mode == "mixed":
            blocks = [1, 2, 3, 576][n] if n < 4 else random_blocks(rng)
            packet = make_packet(rng, args.direction, blocks, rng.randrange(2), rng.randrange(2), rng.randrange(2),
                                 rng.randrange(3) == 0, rng.randrange(4) == 0)
        else:
            # 1,500-byte tunnel packet: payload, two trailer bytes and padding make 94 blocks
            packet = make_packet(rng, args.direction, 94, int(args.mode == "aes256"), 0, 0, 0, 0)
        lines.extend(packet)
    lines.append("E")
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("cbh: wrote %d %s packets for direction %d to %s" % (args.count, args.mode, args.direction, args.out))


if __name__ == "__main__":
    main()
