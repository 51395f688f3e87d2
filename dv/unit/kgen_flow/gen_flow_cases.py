#!/usr/bin/env python3
"""Write the rf_kgen flow testbench cases and the constant files it serves.

Every case is a KEYGEN of rfmodel.keygen.generate() from a fixed seed, with the seed
given to the testbench as the six TRNG words or as the 48 bytes of the seed read. A
case gives the phase that ends each candidate in the model, the key source image that
rf_keyx must receive, NTT(h) for the rows that the rf_keyx stub writes, and h. The
constant files reuse the generators of the rf_kgen_check and rf_ntru solve testbenches:
the FFT and NTT twiddles, q, the keygen rows and the base key table, then the prime
table, the schedule rows and the FFT twiddle file."""

import argparse
import hashlib
import importlib.util
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "unit" / "kgen"))

from rfmodel import consts, engine, keygen  # noqa: E402
from rfmodel.ntt import ntt  # noqa: E402
from gen_check_cases import constant_lines  # noqa: E402


def solver_constants():
    path = ROOT / "dv" / "unit" / "ntru_solve" / "gen_cases.py"
    spec = importlib.util.spec_from_file_location("ntru_solve_cases", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.constant_files


# rf_status_e
STATUS = {"OK": 0, "DMA_ERROR": 2, "ABORTED": 3, "INVALID": 4, "LIMIT": 5, None: 15}
# rf_kgen_phase_e of the phase that ends a candidate, 0 for the accepted one
PHASE_OF = {"range": 2, "parity": 2, "norm": 2, "gram-schmidt": 3, "invertible": 3,
            "gcd": 4, "size": 4, "reduction": 4, "FG range": 4, "accepted": 0}
PHASES = {"none": 0, "seed": 1, "sample": 2, "check": 3, "solve": 4, "expand": 5, "out_h": 6,
          "out_image": 7, "finish": 8}
FLAG_MEMORY = 1
FLAG_EXPORT = 2
BEAT_BYTES = 16

# label, logn, seed number, flags, KEYGEN_LIMIT, expected status, abort phase and the cycles
# into its first instance, slave error of the seed read, of the h write, rf_keyx INVALID. A
# status of None is a kill in place of the abort, which ends the job without a done.
CASES = [
    ("memory_export", 2, 1, FLAG_MEMORY | FLAG_EXPORT, 1024, "OK", "none", 0, 0, 0, 0),
    ("trng", 2, 3, 0, 1024, "OK", "none", 0, 0, 0, 0),
    ("memory_export", 3, 3, FLAG_MEMORY | FLAG_EXPORT, 1024, "OK", "none", 0, 0, 0, 0),
    ("trng_export", 3, 0, FLAG_EXPORT, 1024, "OK", "none", 0, 0, 0, 0),
    ("limit", 2, 1, FLAG_MEMORY, 4, "LIMIT", "none", 0, 0, 0, 0),
    ("limit_zero", 3, 0, 0, 0, "LIMIT", "none", 0, 0, 0, 0),
    ("abort_sample", 2, 3, FLAG_MEMORY, 1024, "ABORTED", "sample", 100, 0, 0, 0),
    ("abort_check", 2, 3, 0, 1024, "ABORTED", "check", 40, 0, 0, 0),
    ("abort_solve", 3, 3, FLAG_MEMORY, 1024, "ABORTED", "solve", 300, 0, 0, 0),
    ("abort_expand", 2, 2, FLAG_MEMORY | FLAG_EXPORT, 1024, "ABORTED", "expand", 6, 0, 0, 0),
    ("abort_out_h", 2, 2, FLAG_MEMORY | FLAG_EXPORT, 1024, "ABORTED", "out_h", 20, 0, 0, 0),
    ("abort_out_image", 3, 2, FLAG_EXPORT, 1024, "ABORTED", "out_image", 3, 0, 0, 0),
    ("abort_seed", 2, 2, FLAG_MEMORY, 1024, "ABORTED", "seed", 4, 0, 0, 0),
    ("abort_finish", 2, 2, FLAG_MEMORY | FLAG_EXPORT, 1024, "ABORTED", "finish", 1, 0, 0, 0),
    ("h_write_error_alone", 3, 2, FLAG_MEMORY, 1024, "DMA_ERROR", "none", 0, 0, 1, 0),
    ("seed_read_error", 2, 2, FLAG_MEMORY, 1024, "DMA_ERROR", "none", 0, 1, 0, 0),
    ("h_write_error", 2, 2, FLAG_MEMORY | FLAG_EXPORT, 1024, "DMA_ERROR", "none", 0, 0, 1, 0),
    ("keyx_invalid", 2, 2, FLAG_MEMORY | FLAG_EXPORT, 1024, "INVALID", "none", 0, 0, 0, 1),
    ("kill_solve", 3, 3, FLAG_MEMORY, 1024, None, "solve", 200, 0, 0, 0),
    ("kill_expand", 2, 2, FLAG_MEMORY, 1024, None, "expand", 4, 0, 0, 0),
]

# The region row of h is asked for in cycle 1 of OUT_H and answered REGION_LATENCY cycles later,
# so an abort or a kill in each cycle from the request to the answer leaves a row in flight.
REGION_LATENCY = 2
for delay in range(1, REGION_LATENCY + 2):
    CASES.append(("abort_out_h_row%d" % delay, 2, 2, FLAG_MEMORY, 1024, "ABORTED", "out_h", delay,
                  0, 0, 0))
    CASES.append(("kill_out_h_row%d" % delay, 2, 2, FLAG_MEMORY, 1024, None, "out_h", delay, 0, 0,
                  0))


def seed_of(logn, number):
    return hashlib.shake_256(("kgflow-%d-%d" % (logn, number)).encode()).digest(keygen.SEED_BYTES)


def case_lines(case):
    label, logn, number, flags, limit, status, abort, delay, rd_err, wr_err, invalid = case
    seed = seed_of(logn, number)
    result = keygen.generate(logn, seed, max(limit, 1))
    if status == "LIMIT":
        assert result.status == "LIMIT", "%s: the model finds a key" % label
    else:
        assert result.status == "OK", "%s: no key in the model" % label
    restarts = result.rejected
    lines = ["case %d %d %d %d %d %d %d %d %d %d %s-%d-%d" % (
        logn, flags, limit, STATUS[status], restarts, PHASES[abort], delay, rd_err, wr_err,
        invalid, label, logn, number)]
    lines.append(" ".join("%016x" % int.from_bytes(seed[8 * k:8 * k + 8], "little")
                          for k in range(keygen.SEED_BYTES // 8)))
    lines.append("cands %d %s" % (len(result.candidates),
                                  " ".join(str(PHASE_OF[c.reason]) for c in result.candidates)))
    n = 1 << logn
    if result.key is None:
        lines.append("nokey")
        return lines, result
    f, g, F, G = result.key
    image = engine.key_image(f, g, F, G)
    assert len(image) == 8 * n
    g_hat = ntt(g)
    f_hat = ntt(f)
    ntt_h = [y * pow(x, consts.Q - 2, consts.Q) % consts.Q for x, y in zip(f_hat, g_hat)]
    assert ntt(result.h) == ntt_h, "NTT(h) of " + label
    lines.append("key")
    lines.append(" ".join("%032x" % int.from_bytes(image[k:k + BEAT_BYTES], "little")
                          for k in range(0, len(image), BEAT_BYTES)))
    lines.append(" ".join("%04x" % v for v in ntt_h))
    lines.append(" ".join("%04x" % v for v in result.h))
    return lines, result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", help="output folder")
    parser.add_argument("--max-logn", type=int, default=10, help="MAX_LOGN of the build")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    solver_constants()(out)
    lines = constant_lines(args.max_logn)
    image = consts.image({"max_logn": args.max_logn})
    lines.append("ninv %d" % (args.max_logn - 1))
    for logn in range(consts.MIN_LOGN, args.max_logn + 1):
        row = consts.CW_ROW + consts.CW_ROW_STRIDE * (logn - consts.MIN_LOGN)
        lines.append("%d %d" % (logn, image[row + consts.CW_ROW_NINV]))
    lines.append("cases %d" % len(CASES))
    for case in CASES:
        more, result = case_lines(case)
        lines += more
        print("%s logn %d: %s, %d rejected" % (case[0], case[1], result.status, result.rejected))
    (out / "cases.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
