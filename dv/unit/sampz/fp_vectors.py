#!/usr/bin/env python3
"""Write binary64 add, sub and mul vectors with host floats as the reference."""

import random
import struct
import sys


def bits(x):
    return struct.unpack("<Q", struct.pack("<d", x))[0]


def value(b):
    return struct.unpack("<d", struct.pack("<Q", b))[0]


def operand(rng):
    kind = rng.randrange(8)
    if kind == 0:
        return rng.getrandbits(64)
    if kind == 1:
        return (rng.getrandbits(1) << 63) | rng.getrandbits(52)
    if kind == 2:
        return rng.choice([0, 1 << 63, 0x7FF0 << 48, 0xFFF0 << 48, 0x0010 << 48, 1, 0x7FEF_FFFF_FFFF_FFFF])
    if kind == 3:
        exp = rng.randrange(1, 60)
        return (rng.getrandbits(1) << 63) | (exp << 52) | rng.getrandbits(52)
    if kind == 4:
        exp = rng.randrange(2000, 2047)
        return (rng.getrandbits(1) << 63) | (exp << 52) | rng.getrandbits(52)
    return (rng.getrandbits(1) << 63) | (rng.randrange(990, 1060) << 52) | rng.getrandbits(52)


def near(rng, a):
    delta = rng.randrange(-40, 41)
    b = (a & ((1 << 63) - 1)) + delta
    b = max(0, min(b, 0x7FEF_FFFF_FFFF_FFFF))
    return (rng.getrandbits(1) << 63) | b


def main():
    count = int(sys.argv[2])
    rng = random.Random(0x5A17)
    with open(sys.argv[1], "w") as out:
        for i in range(count):
            op = i % 3
            a = operand(rng)
            b = near(rng, a) if rng.randrange(4) == 0 else operand(rng)
            if op == 2 and rng.randrange(3) == 0:
                # products that land on and under the subnormal boundary
                b = (rng.getrandbits(1) << 63) | (rng.randrange(1, 40) << 52) | rng.getrandbits(52)
                a = (rng.getrandbits(1) << 63) | (rng.randrange(970, 1030) << 52) | rng.getrandbits(52)
            x = value(a)
            y = value(b)
            try:
                r = x + y if op == 0 else (x - y if op == 1 else x * y)
            except OverflowError:
                r = float("inf")
            out.write("%x %016x %016x %016x\n" % (op, a, b, bits(r)))


if __name__ == "__main__":
    main()
