#!/usr/bin/env python3
"""Write valid ingress messages sealed with zlib's CRC-32, one per line in hex."""
import random
import struct
import sys
import zlib

INSTRUMENTS = 64
SESSIONS = 8


def message(rng, kind, ts):
    body = bytearray(60)
    body[0] = kind
    if kind != 5:
        body[2] = rng.randrange(3 if kind == 4 else 2)
        body[3] = 255 if kind == 4 and rng.random() < 0.3 else rng.randrange(INSTRUMENTS)
        struct.pack_into("<H", body, 4, rng.randrange(SESSIONS))
    if kind == 1:
        body[1] = rng.randrange(4)
    struct.pack_into("<Q", body, 8, ts)
    if kind in (1, 2, 3):
        struct.pack_into("<Q", body, 16, rng.getrandbits(64))
    if kind in (1, 3):
        struct.pack_into("<iI", body, 24, rng.randrange(-2**31, 2**31), rng.getrandbits(32))
    return bytes(body) + struct.pack("<I", zlib.crc32(bytes(body)))


def main():
    rng = random.Random(7)
    ts = 1_000_000
    lines = []
    for _ in range(int(sys.argv[1]) if len(sys.argv) > 1 else 200):
        ts += rng.randrange(1, 1 << 20)
        frame = message(rng, rng.randrange(1, 6), ts)
        # $readmemh wants the most significant byte first
        lines.append(frame[::-1].hex())
    sys.stdout.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
