#!/usr/bin/env python3
"""Write the rf_keccak testbench scripts, one per sponge, with expected values
from hashlib.shake_256 cross-checked against openssl."""

import argparse
import hashlib
import random
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

RATE = 136
SPONGES = 3


def openssl_shake256(message, length):
    tool = shutil.which("openssl")
    if tool is None:
        sys.exit("openssl not found, the SHAKE256 cross-check cannot run")
    with tempfile.NamedTemporaryFile() as handle:
        handle.write(message)
        handle.flush()
        result = subprocess.run(
            [tool, "dgst", "-shake256", "-xoflen", str(length), handle.name],
            capture_output=True, text=True, check=True)
    return bytes.fromhex(result.stdout.strip().split()[-1])


def shake(message, length):
    digest = hashlib.shake_256(message).digest(length)
    if length and openssl_shake256(message, length) != digest:
        sys.exit(f"openssl and hashlib disagree on a {len(message)}-byte message")
    return digest


def hash_to_point(stream, count, q):
    kq = (65536 // q) * q
    coefs = []
    for i in range(0, len(stream) - 1, 2):
        value = (stream[i] << 8) | stream[i + 1]
        if value < kq:
            coefs.append(value % q)
            if len(coefs) == count:
                return coefs, kq
    raise ValueError("stream too short")


class Script:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []

    def hex128(self, chunk):
        return int.from_bytes(chunk.ljust(16, b"\0"), "little")

    def beats(self, message):
        out = []
        pos = 0
        while True:
            size = min(self.rng.choice([0, 1, 3, 7, 8, 9, 13, 15, 16, 16, 16]), len(message) - pos)
            chunk = message[pos:pos + size]
            pos += size
            last = pos == len(message) and (size > 0 or len(message) == 0 or self.rng.random() < 0.5)
            out.append((size, chunk, last))
            if last:
                return out

    def absorb(self, message, cut=None):
        beats = self.beats(message)
        if cut is None:
            self.lines.append(f"absorb {len(beats)}")
        else:
            self.lines.append(f"absorb_cut {len(beats)} {cut}")
        for size, chunk, last in beats:
            self.lines.append(f"{size} {self.hex128(chunk):032x} {int(last)}")

    def op(self, text):
        self.lines.append(text)

    def squeeze(self, expected):
        self.lines.append(f"bytes {len(expected)}")
        for i in range(0, len(expected), 16):
            self.lines.append(f"{self.hex128(expected[i:i + 16]):032x}")

    def coefs(self, coefs, q, kq):
        self.lines.append(f"coefs {len(coefs)} {q} {kq}")
        self.lines.extend(f"{c:04x}" for c in coefs)

    def tape(self, stream, records):
        self.lines.append(f"tape {records}")
        for r in range(records):
            rec = stream[18 * r:18 * r + 18]
            base = int.from_bytes(rec[0:9], "little")
            sign = rec[9] & 1
            accept = int.from_bytes(rec[10:18], "little")
            self.lines.append(f"{base:018x} {sign} {accept:016x}")

    def hash(self, message, lengths):
        self.op("init")
        self.absorb(message)
        self.op("final")
        stream = shake(message, sum(lengths))
        pos = 0
        for length in lengths:
            self.squeeze(stream[pos:pos + length])
            pos += length


def build(seed):
    rng = random.Random(seed)
    scripts = [Script(rng) for _ in range(SPONGES)]
    f_target, v_ctx, f_seed = scripts

    def msg(length):
        return bytes(rng.randrange(256) for _ in range(length))

    # sponge 1 runs alone first, so its permutation must take one round per cycle
    f_target.op("wait 400")
    f_seed.op("wait 400")
    v_ctx.op("init")
    v_ctx.absorb(msg(40))
    v_ctx.op("final_timed 28")
    v_ctx.op("init")

    # fixed message lengths around the rate
    for i, length in enumerate([0, 1, 135, 136, 137, 272]):
        target = scripts[i % SPONGES]
        target.hash(msg(length), [rng.choice([32, 64, 136, 137, 300])])

    # random lengths and split squeezes on every sponge
    for target in scripts:
        for _ in range(4):
            length = rng.randrange(0, 600)
            target.hash(msg(length), [rng.randrange(1, 40), rng.randrange(1, 300), 7, 1])

    # hash-to-point
    for target, q in [(f_target, 12289), (v_ctx, 12289), (v_ctx, 3329), (f_seed, 16381),
                      (f_target, 257)]:
        message = msg(rng.randrange(40, 200))
        count = 512 if q == 12289 else 100
        coefs, kq = hash_to_point(shake(message, 8 * count + 64), count, q)
        target.op("init")
        target.absorb(message)
        target.op("final")
        target.coefs(coefs, q, kq)

    # tape records across rate blocks, stopped by init and by flush
    for records, stop in [(40, "init"), (9, "flush")]:
        seed_bytes = msg(64)
        f_target.op("init")
        f_target.absorb(seed_bytes)
        f_target.op("final")
        f_target.tape(shake(seed_bytes, 18 * records), records)
        f_target.op(stop)

    # save after a partial absorb, reuse the sponge, restore and continue
    for target in (v_ctx, f_seed, f_target):
        for first in (77, 200, 136, 3):
            head = msg(first)
            tail = msg(rng.randrange(0, 300))
            other = msg(rng.randrange(0, 150))
            target.op("init")
            target.absorb(head)
            target.op("save")
            target.hash(other, [48])
            target.op("restore")
            target.absorb(tail)
            target.op("final")
            target.squeeze(shake(head + tail, 200))

    # save must leave the live state usable
    head = msg(45)
    tail = msg(61)
    v_ctx.op("init")
    v_ctx.absorb(head)
    v_ctx.op("save")
    v_ctx.absorb(tail)
    v_ctx.op("final")
    v_ctx.squeeze(shake(head + tail, 64))

    # flush in the middle of an absorb, then a clean hash
    for target in scripts:
        target.op("init")
        target.absorb(msg(90), cut=3)
        target.hash(msg(50), [40])

    for target in scripts:
        target.op("end")
    return scripts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for index, script in enumerate(build(args.seed)):
        (out / f"sponge{index}.txt").write_text("\n".join(script.lines) + "\n")


if __name__ == "__main__":
    main()
