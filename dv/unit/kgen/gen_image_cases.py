#!/usr/bin/env python3
"""Write the rf_kgen_image testbench cases.

Each case is a real key of rfmodel.keygen.generate() from a fixed seed. The testbench
feeds the 2,048 stream words of the accepted candidate to rf_kgen_sample, so that the
store holds f and g, serves F and G from its solver model, and compares every beat with
the key source image of rfmodel.engine.key_image(), the bytes that a LOAD_KEY reads."""

import argparse
import hashlib
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from rfmodel import consts, engine, keygen  # noqa: E402

WORDS = 2048
BEAT_BYTES = 16


def seed_of(label):
    return hashlib.shake_256(label.encode()).digest(keygen.SEED_BYTES)


def sampler_lines(max_logn):
    tables = consts.keygen_tables(max_logn)
    page = consts.keygen_image(tables, {"max_logn": max_logn})
    lines = ["rows %d" % (max_logn - 1)]
    for logn in range(consts.MIN_LOGN, max_logn + 1):
        row = consts.CW_KG_ROW + consts.CW_KG_ROW_STRIDE * (logn - consts.MIN_LOGN)
        lines.append("%d %d %d" % (logn, page[row + consts.CW_KG_ROW_FG_BITS],
                                   page[row + consts.CW_KG_ROW_NORM_BOUND]))
    lines.append("table %d" % len(tables.cdt))
    for k in range(len(tables.cdt)):
        lines.append("%016x" % (page[consts.CW_KG_CDT + 2 * k] |
                                page[consts.CW_KG_CDT + 2 * k + 1] << 32))
    return lines


def key_case(logn, label):
    seed = seed_of(label)
    result = keygen.generate(logn, seed)
    if result.status != "OK":
        raise SystemExit("no key from seed %s at logn %d" % (label, logn))
    f, g, F, G = result.key
    accepted = result.candidates[-1].index
    words = keygen.Stream(logn, seed).words(WORDS * (accepted + 1))[WORDS * accepted:]
    table = keygen.key_table()
    assert keygen.sample_poly(words[:WORDS // 2], logn, table) == f, "f of " + label
    assert keygen.sample_poly(words[WORDS // 2:], logn, table) == g, "g of " + label
    image = engine.key_image(f, g, F, G)
    n = 1 << logn
    assert len(image) == 8 * n
    lines = ["key %d %d" % (logn, accepted)]
    lines += ["%016x" % w for w in words]
    lines += ["%04x" % (c & 0xffff) for c in F + G]
    for k in range(0, len(image), BEAT_BYTES):
        lines.append("%032x" % int.from_bytes(image[k:k + BEAT_BYTES], "little"))
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--logn", type=int, nargs="+", default=[2, 3, 4, 5, 6, 7, 8])
    parser.add_argument("--keys", type=int, default=2, help="keys per logn")
    parser.add_argument("--max-logn", type=int, default=10, help="MAX_LOGN of the build")
    parser.add_argument("--tag", default="kgimage", help="seed label prefix")
    args = parser.parse_args()

    lines = sampler_lines(args.max_logn)
    cases = [(logn, k) for logn in args.logn for k in range(args.keys)]
    lines.append("keys %d" % len(cases))
    for logn, k in cases:
        label = "%s-%d-%d" % (args.tag, logn, k)
        lines += key_case(logn, label)
        print("%s: logn %d" % (label, logn))
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text("\n".join(lines) + "\n")
    print("%d keys" % len(cases))


if __name__ == "__main__":
    main()
