#!/usr/bin/env python3
"""Write the rf_ntt testbench scripts, one per context, and the twiddle file.

Expected values come from a plain NTT written here from the definition (the
forward transform evaluates a at psi^(2 rev(j) + 1), psi = 7^(1024 / n) mod q),
checked against direct evaluation and against rfmodel.ntt."""

import argparse
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from rfmodel import consts as model_consts  # noqa: E402
from rfmodel import ntt as model_ntt  # noqa: E402

Q = 12289
ROOT_2048 = 7
MAX_LOGN = 10
PART = 4 << MAX_LOGN

OPS = {"fwd": 0, "inv": 1, "pmul": 2, "psub": 3, "binv": 4, "check": 5, "verify": 6,
       "load": 7, "store": 8, "clear": 9, "norm": 10}


def rev(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2) if bits else 0


def twiddles(inverse=False):
    g = pow(ROOT_2048, -1, Q) if inverse else ROOT_2048
    return [pow(g, rev(k, 10), Q) for k in range(1024)]


FWD_TW = twiddles()
INV_TW = twiddles(True)


def ntt(a):
    a = [x % Q for x in a]
    n = len(a)
    blocks, half = 1, n // 2
    while half >= 1:
        for i in range(blocks):
            w = FWD_TW[blocks + i]
            for j in range(2 * i * half, 2 * i * half + half):
                u, v = a[j], a[j + half] * w % Q
                a[j], a[j + half] = (u + v) % Q, (u - v) % Q
        blocks, half = blocks * 2, half // 2
    return a


def intt(a):
    a = list(a)
    n = len(a)
    half, blocks = 1, n // 2
    while blocks >= 1:
        for i in range(blocks):
            w = INV_TW[blocks + i]
            for j in range(2 * i * half, 2 * i * half + half):
                u, v = a[j], a[j + half]
                a[j], a[j + half] = (u + v) % Q, (u - v) * w % Q
        half, blocks = half * 2, blocks // 2
    ninv = pow(n, -1, Q)
    return [x * ninv % Q for x in a]


def ntt_by_definition(a):
    n = len(a)
    logn = n.bit_length() - 1
    psi = pow(ROOT_2048, 1024 // n, Q)
    return [sum(c * pow(psi, (2 * rev(j, logn) + 1) * i, Q) for i, c in enumerate(a)) % Q
            for j in range(n)]


def centre(x):
    x %= Q
    return x - Q if x > Q // 2 else x


def self_check(rng):
    if FWD_TW != model_consts.ntt_twiddles() or INV_TW != model_consts.ntt_inverse_twiddles():
        sys.exit("twiddle tables disagree with rfmodel.consts")
    for logn in range(2, MAX_LOGN + 1):
        a = [rng.randrange(Q) for _ in range(1 << logn)]
        if logn <= 6 and ntt(a) != ntt_by_definition(a):
            sys.exit(f"plain ntt differs from its definition at logn {logn}")
        if ntt(a) != model_ntt.ntt(a) or intt(ntt(a)) != a or intt(a) != model_ntt.intt(a):
            sys.exit(f"plain ntt differs from rfmodel.ntt at logn {logn}")


class Script:
    def __init__(self):
        self.lines = []
        self.slots = {}

    def scalars(self, logn, bound):
        self.lines.append(f"scal {logn} {bound} {pow(1 << logn, -1, Q)}")

    def cmd(self, op, logn, a=0, b=0, y=0, signed=0, flag=-1, norm=-1, data=None, expect=None):
        self.lines.append(f"cmd {OPS[op]} {logn} {a} {b} {y} {signed} {flag} {norm}")
        if data is not None:
            self.lines.extend(f"{v & 0xFFFF:04x}" for v in data)
        if expect is not None:
            self.lines.extend(f"{v & 0xFFFF:04x}" for v in expect)

    def load(self, logn, base, values, signed=0, norm=-1):
        self.cmd("load", logn, a=base, signed=signed, norm=norm, data=values)

    def store(self, logn, base, values):
        self.cmd("store", logn, a=base, expect=values)


def bound(logn):
    return model_consts.params(logn).bound


def basic_ops(script, rng, logn, base_sets):
    n = 1 << logn
    a_at, b_at, y_at = base_sets
    a = [rng.randrange(Q) for _ in range(n)]
    b = [rng.randrange(Q) for _ in range(n)]
    script.scalars(logn, bound(logn))
    script.load(logn, a_at, a)
    script.load(logn, b_at, b)
    script.cmd("fwd", logn, a=a_at, y=y_at)
    script.store(logn, y_at, ntt(a))
    script.cmd("inv", logn, a=b_at, y=b_at)
    script.store(logn, b_at, intt(b))
    script.cmd("pmul", logn, a=a_at, b=y_at, y=a_at)
    script.store(logn, a_at, [x * y % Q for x, y in zip(a, ntt(a))])
    script.cmd("psub", logn, a=y_at, b=b_at, y=y_at)
    script.store(logn, y_at, [(x - y) % Q for x, y in zip(ntt(a), intt(b))])
    # round trip in place
    script.load(logn, a_at, a)
    script.cmd("fwd", logn, a=a_at, y=a_at)
    script.cmd("inv", logn, a=a_at, y=a_at)
    script.store(logn, a_at, a)


def special_ops(script, rng, logn, base_sets):
    n = 1 << logn
    a_at, b_at, y_at = base_sets
    script.scalars(logn, bound(logn))
    # zero check
    script.cmd("clear", logn, a=a_at)
    script.store(logn, a_at, [0] * n)
    script.cmd("check", logn, a=a_at, flag=0)
    one_hot = [0] * n
    one_hot[rng.randrange(n)] = rng.randrange(1, Q)
    script.load(logn, a_at, one_hot)
    script.cmd("check", logn, a=a_at, flag=1)
    # batch inversion
    a = [rng.randrange(1, Q) for _ in range(n)]
    script.load(logn, a_at, a)
    script.cmd("binv", logn, a=a_at, y=y_at, flag=0)
    script.store(logn, y_at, [pow(x, Q - 2, Q) for x in a])
    a[rng.randrange(n)] = 0
    script.load(logn, a_at, a)
    script.cmd("binv", logn, a=a_at, y=y_at, flag=1)
    # signed load reduces mod q and adds the squares as given, norm_add adds centred squares
    signed = [rng.randrange(-32768, 32768) for _ in range(n)]
    raw = sum(v * v for v in signed)
    norm = min(raw, 0xFFFFFFFF)
    script.load(logn, a_at, signed, signed=1, norm=norm)
    script.store(logn, a_at, [v % Q for v in signed])
    small = [rng.randrange(-700, 701) for _ in range(n)]
    script.load(logn, b_at, [v % Q for v in small])
    total = min(norm + sum(v * v for v in small), 0xFFFFFFFF)
    script.cmd("norm", logn, a=b_at, flag=int(norm + sum(v * v for v in small) > 0xFFFFFFFF), norm=total)
    # the verify that follows reports and clears the sum
    script.load(logn, b_at, [0] * n)
    script.cmd("verify", logn, a=b_at, b=b_at, y=y_at, flag=int(total > bound(logn)), norm=total)


def verify_case(script, rng, logn, base_sets, tamper):
    n = 1 << logn
    a_at, b_at, y_at = base_sets
    h = [rng.randrange(Q) for _ in range(n)]
    limit = int((bound(logn) / (2 * n)) ** 0.5 * 0.9)
    s1 = [rng.randrange(-limit, limit + 1) for _ in range(n)]
    s2 = [rng.randrange(-limit, limit + 1) for _ in range(n)]
    product = intt([x * y % Q for x, y in zip(ntt([v % Q for v in s2]), ntt(h))])
    c = [(x + y) % Q for x, y in zip(s1, product)]
    if tamper:
        for spot in rng.sample(range(n), 4):
            c[spot] = (c[spot] + Q // 2) % Q
    expect_s1 = [centre(x - y) for x, y in zip(c, product)]
    norm = sum(v * v for v in expect_s1) + sum(v * v for v in s2)
    ok, _, model_norm = model_ntt.verify(h, c, s2, bound(logn))
    if model_norm != norm or ok != (norm <= bound(logn)) or ok == tamper:
        sys.exit("synthetic verify case disagrees with rfmodel.ntt.verify")
    script.scalars(logn, bound(logn))
    junk = [rng.randrange(-3000, 3001) for _ in range(n)]
    script.load(logn, a_at, junk, signed=1, norm=sum(v * v for v in junk))
    script.load(logn, a_at, s2, signed=1, norm=sum(v * v for v in s2))
    script.cmd("fwd", logn, a=a_at, y=a_at)
    script.load(logn, b_at, h)
    script.cmd("fwd", logn, a=b_at, y=b_at)
    script.cmd("pmul", logn, a=a_at, b=b_at, y=a_at)
    script.cmd("inv", logn, a=a_at, y=a_at)
    script.load(logn, b_at, c)
    script.cmd("verify", logn, a=b_at, b=a_at, y=y_at, flag=int(norm > bound(logn)), norm=norm)
    script.store(logn, y_at, expect_s1)


def build(seed):
    rng = random.Random(seed)
    self_check(rng)
    f_ctx, v_ctx = Script(), Script()

    def bases(logn):
        n = 1 << logn
        return (0, n if n < PART // 4 else PART // 4, 2 * n if n < PART // 4 else PART // 2)

    for logn in range(2, MAX_LOGN + 1):
        basic_ops(f_ctx if logn % 2 else v_ctx, rng, logn, bases(logn))
    for logn in (2, 3, 5, 9):
        special_ops(v_ctx if logn % 2 else f_ctx, rng, logn, bases(logn))
    # both partitions at once: long f work against verifies on v
    basic_ops(f_ctx, rng, 10, bases(10))
    special_ops(f_ctx, rng, 10, bases(10))
    for logn, tamper in ((9, False), (9, True), (10, False), (10, True), (2, False), (4, True)):
        verify_case(v_ctx, rng, logn, bases(logn), tamper)
    # a flush in the middle of a transform, then a clean one
    for script in (f_ctx, v_ctx):
        logn = 8
        a = [rng.randrange(Q) for _ in range(1 << logn)]
        script.scalars(logn, bound(logn))
        script.load(logn, 0, a)
        script.lines.append("flush_after fwd 8 0 0 0 40")
        script.load(logn, 0, a)
        script.cmd("fwd", logn, a=0, y=0)
        script.store(logn, 0, ntt(a))
    for script in (f_ctx, v_ctx):
        script.lines.append("end")
    return f_ctx, v_ctx


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for index, script in enumerate(build(args.seed)):
        (out / f"ctx{index}.txt").write_text("\n".join(script.lines) + "\n")
    (out / "twiddles.txt").write_text(
        "".join(f"{f:04x} {i:04x}\n" for f, i in zip(FWD_TW, INV_TW)))
    (out / "q.txt").write_text(f"{Q} {(1 << 32) // Q}\n")


if __name__ == "__main__":
    main()
