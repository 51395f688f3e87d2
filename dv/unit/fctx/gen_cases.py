#!/usr/bin/env python3
"""Write the job script and the expected images of the F context test.

Every expected value comes from dv/model (rfmodel). The region images use the
row layout of the key regions: rows of two complex entries, entry 2r in bits
127:0 as (re, im) with re in the upper half.
"""

import argparse
import copy
import os
import struct
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from rfmodel import consts, engine, fpmath, ntru, sampler  # noqa: E402

OP_LOAD_KEY = 1
OP_SIGN = 2
OP_SIGN_DET = 3

KEY_BASE = 0x1_0000_0000
MSG_BASE = 0x2_0000_0000
SIG_BASE = 0x3_0000_0000
STRIDE = 0x1_0000
# added to every NTT(h) point by the testbench, as in tb_rf_fctx.sv
PK_SHIFT = 6144


def bits(x):
    return struct.unpack("<Q", struct.pack("<d", x))[0]


def write_bytes(path, data):
    with open(path, "w") as out:
        for byte in data:
            out.write("%02x\n" % byte)


def tree_entries(tree, logn):
    # region order: l10 entries, left subtree, right subtree; a logn 1 node is l10, (leaf, leaf)
    l10, left, right = tree
    if logn == 1:
        return [l10[0], (left, right)]
    return list(l10) + tree_entries(left, logn - 1) + tree_entries(right, logn - 1)


def region_rows(key):
    entries = list(key.b00) + list(key.b01) + list(key.b10) + list(key.b11)
    entries += tree_entries(key.tree, key.logn)
    rows = []
    for r in range(0, len(entries), 2):
        (re0, im0), (re1, im1) = entries[r], entries[r + 1]
        rows.append("%016x%016x%016x%016x" % (bits(re1), bits(im1), bits(re0), bits(im0)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--logn", type=int, nargs=2, default=[2, 3],
                        help="logn of the keys in regions 0 and 1 (default 2 3)")
    parser.add_argument("--no-limit-case", action="store_true",
                        help="leave out the RESTART_LIMIT job, whose message search is slow at large logn")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    cfg = {"max_logn": 10, "key_slots": 2}
    image = consts.image(cfg)
    with open(os.path.join(args.out, "const_words.hex"), "w") as out:
        for word in range(8192):
            out.write("%08x\n" % image.get(word, 0))

    jobs = []
    case_index = [0]

    def new_case():
        case_index[0] += 1
        return case_index[0] - 1

    def job(opcode, region, logn, case, limit, done, key="-", msg=b"", sig="-", trng="-", rows="-",
            abort=0, error="-", restarts=None):
        count = done.restarts if restarts is None else restarts
        jobs.append("%d %d %d %d %d %d %d %d %s %s %s %s %s %d %s" % (
            opcode, region, logn, case, len(msg), limit, done.status, count, key,
            "case%d_msg.hex" % case, sig, trng, rows, abort, error))

    def files(case, item):
        return os.path.join(args.out, "case%d_%s" % (case, item))

    model = engine.Engine(cfg)
    for region, logn in enumerate(args.logn):
        case = new_case()
        f, g, F, G = ntru.keygen(logn, seed="fctx-%d-%d" % (args.seed, case))
        msg = bytes((37 * k + case) & 0xFF for k in range(29 + 3 * case))
        trng = bytes((11 * k + 5 * case + 3) & 0xFF for k in range(engine.TRNG_BYTES))
        write_bytes(files(case, "key.hex"), engine.key_image(f, g, F, G))
        write_bytes(files(case, "msg.hex"), msg)
        write_bytes(files(case, "trng.hex"), trng)

        done, _ = model.load_key(region, 0, logn, f, g, F, G)
        key = model.regions[(region, 0)]
        with open(files(case, "rows.hex"), "w") as out:
            out.write("\n".join(region_rows(key)) + "\n")
        job(OP_LOAD_KEY, region, logn, case, 0xFFFF, done, key="case%d_key.hex" % case,
            rows="case%d_rows.hex" % case)

        done, sig = model.sign_det(region, 0, msg)
        write_bytes(files(case, "det.hex"), sig + bytes(-len(sig) % 16))
        job(OP_SIGN_DET, region, logn, case, 0xFFFF, done, msg=msg, sig="case%d_det.hex" % case)

        done, sig = model.sign_trng(region, 0, msg, trng)
        write_bytes(files(case, "sign.hex"), sig + bytes(-len(sig) % 16))
        job(OP_SIGN, region, logn, case, 0xFFFF, done, msg=msg, sig="case%d_sign.hex" % case,
            trng="case%d_trng.hex" % case)

    # an empty message still reads one empty beat and absorbs nothing
    case = new_case()
    write_bytes(files(case, "msg.hex"), b"")
    done, sig = model.sign_det(0, 0, b"")
    write_bytes(files(case, "det.hex"), sig + bytes(-len(sig) % 16))
    job(OP_SIGN_DET, 0, args.logn[0], case, 0xFFFF, done, sig="case%d_det.hex" % case)

    # a message that needs a norm restart with the key of region 0, signed with RESTART_LIMIT 1
    if not args.no_limit_case:
        region, logn = 0, args.logn[0]
        limited = engine.Engine(cfg, restart_limit=1)
        limited.regions = model.regions
        for attempt in range(2000):
            msg = b"restart %d" % attempt
            done, _ = model.sign_det(region, 0, msg)
            if done.status == engine.OK and done.restarts >= 1:
                break
        else:
            raise SystemExit("no message with a norm restart found")
        case = new_case()
        write_bytes(files(case, "msg.hex"), msg)
        done, _ = limited.sign_det(region, 0, msg)
        assert done.status == engine.LIMIT
        job(OP_SIGN_DET, region, logn, case, 1, done, msg=msg)

    # a key whose G does not solve the NTRU equation
    case = new_case()
    f, g, F, G = ntru.keygen(2, seed="fctx-bad-%d" % args.seed)
    G = list(G)
    G[0] += 1
    write_bytes(files(case, "key.hex"), engine.key_image(f, g, F, G))
    write_bytes(files(case, "msg.hex"), b"")
    done, _ = engine.Engine(cfg).load_key(1, 0, 2, f, g, F, G)
    assert done.status == engine.INVALID
    job(OP_LOAD_KEY, 1, 2, case, 0xFFFF, done, key="case%d_key.hex" % case)

    # aborts and slave errors; the statuses follow doc/interface.rst, and the jobs
    # after them check that nothing of the failed job is left behind
    region, logn, case = 1, args.logn[1], 1
    msg = bytes((37 * k + case) & 0xFF for k in range(29 + 3 * case))
    f, g, F, G = ntru.keygen(logn, seed="fctx-%d-%d" % (args.seed, case))
    aborted = engine.Completion(engine.ABORTED)
    job(OP_LOAD_KEY, region, logn, case, 0xFFFF, aborted, key="case%d_key.hex" % case, abort=1500)
    done, _ = model.load_key(region, 0, logn, f, g, F, G)
    job(OP_LOAD_KEY, region, logn, case, 0xFFFF, done, key="case%d_key.hex" % case,
        rows="case%d_rows.hex" % case)
    job(OP_SIGN_DET, region, logn, case, 0xFFFF, aborted, msg=msg, abort=1200, restarts=-1)
    done, _ = model.sign_det(region, 0, msg)
    job(OP_SIGN_DET, region, logn, case, 0xFFFF, done, msg=msg, sig="case%d_det.hex" % case)
    # an abort at the first signature beat stops the write and completes ABORTED
    job(OP_SIGN_DET, region, logn, case, 0xFFFF, aborted, msg=msg, abort=-1, restarts=-1)
    job(OP_SIGN_DET, region, logn, case, 0xFFFF, done, msg=msg, sig="case%d_det.hex" % case)
    failed = engine.Completion(engine.DMA_ERROR)
    job(OP_SIGN_DET, region, logn, case, 0xFFFF, failed, msg=msg, error="read", restarts=-1)
    job(OP_SIGN_DET, region, logn, case, 0xFFFF, failed, msg=msg, error="write", restarts=-1)
    job(OP_SIGN_DET, region, logn, case, 0xFFFF, done, msg=msg, sig="case%d_det.hex" % case)

    # region 0 rows changed by the testbench for one job each and put back after it. The basis
    # times 2^12 puts every norm far over the bound. NTT(h) plus PK_SHIFT at every point adds that
    # constant to h, which makes the s1 of the verify-after-sign far too long.
    region, logn, case = 0, args.logn[0], 0
    msg = bytes((37 * k + case) & 0xFF for k in range(29 + 3 * case))
    key = model.regions[(region, 0)]
    for kind, limit in (("basis", 1), ("pk", 0xFFFF)):
        changed = copy.copy(key)
        if kind == "basis":
            for name in ("b00", "b01", "b10", "b11"):
                setattr(changed, name, [(re * 4096.0, im * 4096.0) for re, im in getattr(key, name)])
        else:
            changed.h = list(key.h)
            changed.h[0] = (changed.h[0] + PK_SHIFT) % consts.Q
        state = key.prefix.copy()
        state.update(msg)
        seed = state.digest(engine.SEED_BYTES)
        done, _ = engine.Engine(cfg, restart_limit=limit)._sign(changed, msg, engine.det_salt(logn),
                                                                sampler.Tape(seed))
        assert done.status == (engine.LIMIT if kind == "basis" else engine.VERIFY_FAIL), (kind, done.name, done.restarts)
        job(OP_SIGN_DET, region, logn, case, limit, done, msg=msg, error=kind)
    done, sig = model.sign_det(region, 0, msg)
    write_bytes(files(case, "det.hex"), sig + bytes(-len(sig) % 16))
    job(OP_SIGN_DET, region, logn, case, 0xFFFF, done, msg=msg, sig="case%d_det.hex" % case)

    # a logn 4 key in region 0 after a key read that fails, an abort in the key read and a key
    # whose leaves are out of range, then signed both ways
    region, logn = 0, 4
    case = new_case()
    deep = engine.Engine(cfg)
    f, g, F, G = ntru.keygen(logn, seed="fctx-%d-%d" % (args.seed, case))
    msg = bytes((29 * k + case) & 0xFF for k in range(45))
    trng = bytes((13 * k + case) & 0xFF for k in range(engine.TRNG_BYTES))
    write_bytes(files(case, "key.hex"), engine.key_image(f, g, F, G))
    write_bytes(files(case, "msg.hex"), msg)
    write_bytes(files(case, "trng.hex"), trng)
    job(OP_LOAD_KEY, region, logn, case, 0xFFFF, failed, key="case%d_key.hex" % case, error="key")
    job(OP_LOAD_KEY, region, logn, case, 0xFFFF, aborted, key="case%d_key.hex" % case, abort=6)
    scaled_case = new_case()
    scaled = [[2 * x for x in poly] for poly in (f, g, F, G)]
    write_bytes(files(scaled_case, "key.hex"), engine.key_image(*scaled))
    write_bytes(files(scaled_case, "msg.hex"), b"")
    done, _ = deep.load_key(0, 0, logn, *scaled)
    assert done.status == engine.INVALID
    job(OP_LOAD_KEY, region, logn, scaled_case, 0xFFFF, done, key="case%d_key.hex" % scaled_case)
    done, _ = deep.load_key(0, 0, logn, f, g, F, G)
    with open(files(case, "rows.hex"), "w") as out:
        out.write("\n".join(region_rows(deep.regions[(0, 0)])) + "\n")
    job(OP_LOAD_KEY, region, logn, case, 0xFFFF, done, key="case%d_key.hex" % case,
        rows="case%d_rows.hex" % case)
    done, sig = deep.sign_det(0, 0, msg)
    write_bytes(files(case, "det.hex"), sig + bytes(-len(sig) % 16))
    job(OP_SIGN_DET, region, logn, case, 0xFFFF, done, msg=msg, sig="case%d_det.hex" % case)
    done, sig = deep.sign_trng(0, 0, msg, trng)
    write_bytes(files(case, "sign.hex"), sig + bytes(-len(sig) % 16))
    job(OP_SIGN, region, logn, case, 0xFFFF, done, msg=msg, sig="case%d_sign.hex" % case,
        trng="case%d_trng.hex" % case)

    # a bus fault in the middle of a SIGN_DET stops both flows with no completion; it is the
    # last job, because the context then holds until reset
    region, logn, case = 1, args.logn[1], 1
    msg = bytes((37 * k + case) & 0xFF for k in range(29 + 3 * case))
    job(OP_SIGN_DET, region, logn, case, 0xFFFF, aborted, msg=msg, abort=1500, error="fault",
        restarts=-1)

    with open(os.path.join(args.out, "jobs.txt"), "w") as out:
        out.write("\n".join(jobs) + "\n")
    print("wrote %d jobs to %s" % (len(jobs), args.out))


if __name__ == "__main__":
    main()
