"""SA context image layout."""

import struct

CONTEXT_BYTES = 512

FLAG_VALID = 1 << 0
FLAG_INGRESS = 1 << 1
FLAG_CBC = 1 << 2
FLAG_KEY256 = 1 << 3
FLAG_TUNNEL = 1 << 4
FLAG_OUTER_V6 = 1 << 5
FLAG_UDP = 1 << 6
FLAG_ESN = 1 << 7
FLAG_DSCP_SET = 1 << 8

STATE_CHECKED_OUT = 1 << 0
STATE_SOFT_EXPIRED = 1 << 1
STATE_HARD_EXPIRED = 1 << 2

OFFSET_SEQ = 0x0C0
OFFSET_LEASE = 0x0C8
OFFSET_BYTES = 0x0D0
OFFSET_PKTS = 0x0D8
OFFSET_STATE = 0x0E0


class Context:
    """One context image, packed and parsed as the block stores it."""

    def __init__(self, flags=FLAG_VALID, spi=0, salt=bytes(4), key=bytes(32),
                 template=bytes(64), soft_bytes=0, hard_bytes=0, soft_pkts=0,
                 hard_pkts=0, seq=0, lease=0, byte_count=0, pkt_count=0,
                 state=0, adjust=0, hmac_key=bytes(32), window=bytes(128)):
        self.flags = flags
        self.spi = spi
        self.salt = bytes(salt)
        self.key = bytes(key).ljust(32, b"\0")
        self.template = bytes(template).ljust(64, b"\0")
        self.soft_bytes = soft_bytes
        self.hard_bytes = hard_bytes
        self.soft_pkts = soft_pkts
        self.hard_pkts = hard_pkts
        self.seq = seq
        self.lease = lease
        self.byte_count = byte_count
        self.pkt_count = pkt_count
        self.state = state
        self.adjust = adjust
        self.hmac_key = bytes(hmac_key).ljust(32, b"\0")
        self.window = bytes(window).ljust(128, b"\0")

    @property
    def key_bytes(self):
        return self.key[:32] if self.flags & FLAG_KEY256 else self.key[:16]

    def has(self, flag):
        return bool(self.flags & flag)

    def pack(self):
        image = bytearray(CONTEXT_BYTES)
        struct.pack_into("<II4sH", image, 0x000, self.flags, self.spi,
                         self.salt, self.adjust)
        struct.pack_into("<QQQQ", image, 0x010, self.soft_bytes,
                         self.hard_bytes, self.soft_pkts, self.hard_pkts)
        image[0x040:0x060] = self.key
        image[0x060:0x080] = self.hmac_key
        image[0x080:0x0C0] = self.template
        struct.pack_into("<QQQQI", image, OFFSET_SEQ, self.seq, self.lease,
                         self.byte_count, self.pkt_count, self.state)
        image[0x100:0x180] = self.window
        return bytes(image)

    @classmethod
    def parse(cls, image):
        if len(image) != CONTEXT_BYTES:
            raise ValueError("context image is %d bytes, not 512" % len(image))
        flags, spi, salt, adjust = struct.unpack_from("<II4sH", image, 0x000)
        limits = struct.unpack_from("<QQQQ", image, 0x010)
        mutable = struct.unpack_from("<QQQQI", image, OFFSET_SEQ)
        return cls(flags=flags, spi=spi, salt=salt, key=image[0x040:0x060],
                   template=image[0x080:0x0C0], soft_bytes=limits[0],
                   hard_bytes=limits[1], soft_pkts=limits[2],
                   hard_pkts=limits[3], seq=mutable[0], lease=mutable[1],
                   byte_count=mutable[2], pkt_count=mutable[3],
                   state=mutable[4], adjust=adjust,
                   hmac_key=image[0x060:0x080], window=image[0x100:0x180])
