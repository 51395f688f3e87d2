#!/usr/bin/env python3
"""Cases of one depth of the Babai reduction, drawn from the model's solve."""

import argparse
import math
import random
import struct
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from rfmodel import fpmath as fm  # noqa: E402
from rfmodel import keygen, schedule  # noqa: E402
from rfmodel.ntru import galois_conjugate, lift, poly_mul  # noqa: E402

DIGIT_BITS = 31
DIGIT_MASK = (1 << DIGIT_BITS) - 1
ROW_WORDS = 4
ROWS = 2048
SLOT_LOG = 9

PASS = {"FFT": 0, "IFFT": 1, "ADD": 4, "CMULJ": 7, "NORM2": 11, "LOAD_F64": 20, "RDIV": 21,
        "VSCALE": 22, "STORE_K": 23}
SLOT = {"f": 0, "g": 1, "w": 2, "F": 3, "G": 4}
RESULT = {"ok": 0, "size": 2, "reduction": 4}
TRACE_K = 3
TRACE_STEP = 4


def f64_bits(x):
    return struct.unpack("<Q", struct.pack("<d", x))[0]


def digits(value, words):
    out = [(value >> (DIGIT_BITS * i)) & DIGIT_MASK for i in range(words)]
    out[-1] = (value >> (DIGIT_BITS * (words - 1))) & 0xFFFFFFFF
    return out


def plane_rows(logm):
    return max(1, (1 << logm) // ROW_WORDS)


def rows_of(values, words, logm):
    """word i of coefficient c is word c mod 4 of row i * plane_rows + c / 4"""
    m = 1 << logm
    per = [digits(v, words) for v in values]
    rows = []
    for i in range(words):
        for r in range(plane_rows(logm)):
            row = [0] * ROW_WORDS
            for w in range(ROW_WORDS):
                c = ROW_WORDS * r + w
                if c < m:
                    row[w] = per[c][i]
            rows.append(row)
    return rows


def approx_bits(values, words):
    return [f64_bits(x) for x in keygen.approximate(values, words, schedule.WINDOW_WORDS)]


class Case:
    def __init__(self, name):
        self.name = name
        self.lines = [f"# {name}"]

    def rows(self, tag, base, rows):
        self.lines.append(f"{tag} {base} {len(rows)}")
        self.lines.extend(" ".join(f"{w:08x}" for w in reversed(r)) for r in rows)


class Reducer:
    """the model's reduce(), step by step, with every value the hardware exchanges"""

    def __init__(self, f, g, F, G, logn, depth):
        self.plan = schedule.plan(logn)
        self.row = self.plan.rows[depth]
        self.logn = logn
        self.depth = depth
        self.logm = logn - depth
        self.f, self.g, self.F, self.G = f, g, F, G

    def run(self):
        row, logm = self.row, self.logm
        f, g, F, G = self.f, self.g, self.F, self.G
        af = keygen.approximate(f, row.fg_words, schedule.WINDOW_WORDS)
        ag = keygen.approximate(g, row.fg_words, schedule.WINDOW_WORDS)
        fa = fm.fft(fm.from_coefs(af), logm)
        ga = fm.fft(fm.from_coefs(ag), logm)
        inverse = [fm.div(1.0, fm.add(fm.norm2(a)[0], fm.norm2(b)[0])) for a, b in zip(fa, ga)]
        self.prologue = (approx_bits(f, row.fg_words), approx_bits(g, row.fg_words))
        self.steps = []
        self.result = "ok"
        for step in row.steps:
            record = {"step": step, "F_in": F, "G_in": G,
                      "approx": (approx_bits(F, step.words), approx_bits(G, step.words))}
            self.steps.append(record)
            Fa = fm.fft(fm.from_coefs(keygen.approximate(F, step.words, schedule.WINDOW_WORDS)), logm)
            Ga = fm.fft(fm.from_coefs(keygen.approximate(G, step.words, schedule.WINDOW_WORDS)), logm)
            quotient = []
            for A, B, a, b, w in zip(Fa, Ga, fa, ga, inverse):
                num = fm.cadd(fm.cmulj(A, a), fm.cmulj(B, b))
                quotient.append((fm.mul(num[0], w), fm.mul(num[1], w)))
            scale = math.ldexp(1.0, -step.exponent)
            k = []
            flag = False
            for x in fm.to_coefs(fm.ifft(quotient, logm)):
                x = fm.mul(x, scale)
                if not -keygen.K_LIMIT < x < keygen.K_LIMIT:
                    flag = True
                    k.append(0)
                else:
                    k.append(fm.rint(x))
            record["k"] = k
            record["flag"] = flag
            if flag:
                self.result = "reduction"
                return
            F = [x - (y << step.shift) for x, y in zip(F, poly_mul(k, f))]
            G = [x - (y << step.shift) for x, y in zip(G, poly_mul(k, g))]
            record["F"], record["G"] = F, G
            size = not (keygen.fits(F, step.bits) and keygen.fits(G, step.bits))
            record["size"] = size
            if size:
                self.result = "size"
                return
        self.F, self.G = F, G


def wrap(values, words):
    """the value a word plane set of `words` words holds, two's complement"""
    top = 1 << (DIGIT_BITS * words)
    return [((v + top // 2) % top) - top // 2 for v in values]


def emit(case, red, bases, core_latency_words=None):
    row, logm, logn, depth = red.row, red.logm, red.logn, red.depth
    m = 1 << logm
    base_f, base_g, base_F, base_G, base_k = bases
    lines = case.lines
    last = red.steps[-1]["step"]
    lines.append(f"start {logn} {depth} {base_f} {base_g} {row.fg_words} {base_F} {base_G} {base_k} "
                 f"{row.big_bits} {row.lo} {row.hi} {len(row.steps)}")
    case.rows("load", base_f, rows_of(red.f, row.fg_words, logm))
    case.rows("load", base_g, rows_of(red.g, row.fg_words, logm))
    case.rows("load", base_F, rows_of(red.F_lift, row.big_words, logm))
    case.rows("load", base_G, rows_of(red.G_lift, row.big_words, logm))

    def approx(base, words, values):
        lines.append(f"approx {logm} {base} {words} {m}")
        lines.extend(f"{v:016x}" for v in values)

    def pass_line(op, a, b, y, scalar=0, flag=0, k=None):
        lines.append(f"pass {PASS[op]} {logm} {SLOT[a] << SLOT_LOG} {SLOT[b] << SLOT_LOG} "
                     f"{SLOT[y] << SLOT_LOG} {scalar:016x} {flag} {len(k) if k else 0}")
        if k:
            lines.extend(f"{v & 0xFFFFFFFF:08x}" for v in k)

    one = f64_bits(1.0)
    approx(base_f, row.fg_words, red.prologue[0])
    approx(base_g, row.fg_words, red.prologue[1])
    pass_line("LOAD_F64", "f", "f", "f")
    pass_line("LOAD_F64", "g", "g", "g")
    if logm > 1:
        pass_line("FFT", "f", "f", "f")
        pass_line("FFT", "g", "g", "g")
    pass_line("NORM2", "f", "g", "F")
    pass_line("RDIV", "F", "F", "w", scalar=one)
    for t, rec in enumerate(red.steps):
        step = rec["step"]
        approx(base_F, step.words, rec["approx"][0])
        approx(base_G, step.words, rec["approx"][1])
        pass_line("LOAD_F64", "F", "F", "F")
        pass_line("LOAD_F64", "G", "G", "G")
        if logm > 1:
            pass_line("FFT", "F", "F", "F")
            pass_line("FFT", "G", "G", "G")
        pass_line("CMULJ", "F", "f", "F")
        pass_line("CMULJ", "G", "g", "G")
        pass_line("ADD", "F", "G", "F")
        pass_line("VSCALE", "F", "w", "F")
        if logm > 1:
            pass_line("IFFT", "F", "F", "F")
        pass_line("STORE_K", "F", "F", "F", scalar=f64_bits(math.ldexp(1.0, -step.exponent)),
                  flag=int(rec["flag"]), k=rec["k"])
        if rec["flag"]:
            break
        for name, base, base_small, values in (("F", base_F, base_f, rec["F"]),
                                               ("G", base_G, base_g, rec["G"])):
            size = int(rec["size"])
            lines.append(f"msub {logm} {base} {base_small} {base_k} {step.words} {row.fg_words} "
                         f"{step.shift} {step.bits} {size}")
            # the planes MSUB writes: W_t words of the value, wrapped when it misses the bound
            case.rows("result", base, rows_of(wrap(values, step.words), step.words, logm))
        case.rows("trace_k", base_k, rows_of(rec["k"], 2, logm))
        lines.append(f"trace {TRACE_K} {depth} {t} {base_k} {base_k} 2")
        if rec["size"]:
            break
        words = step.after
        case.rows("trace_f", base_F, rows_of(rec["F"], words, logm))
        case.rows("trace_g", base_G, rows_of(rec["G"], words, logm))
        lines.append(f"trace {TRACE_STEP} {depth} {t} {base_F} {base_G} {words}")
    lines.append(f"done {RESULT[red.result]} {last.after if red.result == 'ok' else 0}")


def place(logm, words_fg, words_big):
    span = max(4, plane_rows(logm))
    bases = []
    at = 0
    for planes in (words_fg, words_fg, words_big, words_big, 2):
        bases.append(at)
        at += -(-planes * plane_rows(logm) // span) * span
    if at > ROWS:
        raise SystemExit("case does not fit the solver memory")
    return bases


def solved(logn, seed):
    result = keygen.generate(logn, seed)
    if result.status != "OK":
        raise SystemExit(f"no key at logn {logn}")
    f, g, _, _ = result.key
    return f, g


def depth_inputs(f, g, logn, depth):
    plan = schedule.plan(logn)
    chain = keygen.descend(f, g, plan, keygen.Trace())
    trace = keygen.Trace(keep=True)
    keygen.solve(f, g, plan, trace)
    lifted = [v for v in trace.values if v[0] == "FG large" and v[1] == depth]
    values = lifted[0][2]
    m = 1 << (logn - depth)
    return chain[depth][0], chain[depth][1], values[:m], values[m:], trace


def reducer(f, g, F, G, logn, depth):
    red = Reducer(f, g, F, G, logn, depth)
    red.F_lift, red.G_lift = F, G
    red.run()
    return red


def check_against_solve(red, trace):
    """the step values equal those of the model's own solve"""
    ks = [v[2] for v in trace.values if v[0] == "k" and v[1] == red.depth]
    fg = [v[2] for v in trace.values if v[0] == "FG step" and v[1] == red.depth]
    m = 1 << red.logm
    for t, rec in enumerate(red.steps):
        if rec["k"] != ks[t] or rec["F"] + rec["G"] != fg[t]:
            raise SystemExit(f"step {t} of depth {red.depth} differs from the model's solve")


def build(out, seed, logns, sweep):
    rng = random.Random(seed)
    names = []
    for logn in logns:
        key_seed = bytes(rng.randrange(256) for _ in range(48))
        f0, g0 = solved(logn, key_seed)
        for depth in range(logn):
            f, g, F, G, trace = depth_inputs(f0, g0, logn, depth)
            red = reducer(f, g, F, G, logn, depth)
            check_against_solve(red, trace)
            names.append(write(out, f"logn{logn}_depth{depth}", red))
        # a lifted F with a large error term is not reduced into the bounds of the steps
        depth = logn - 1
        f, g, F, G, _ = depth_inputs(f0, g0, logn, depth)
        row = schedule.plan(logn).rows[depth]
        F = [x + (1 << (row.big_bits - 2)) for x in F]
        red = reducer(f, g, F, G, logn, depth)
        if red.result == "ok":
            raise SystemExit(f"the perturbed case of logn {logn} is not rejected")
        # at logn 10 the perturbed factors leave their range after ten steps instead
        names.append(write(out, f"logn{logn}_depth{depth}_{red.result}", red))
        # f = g = 0 gives w = 1/0 and NaN factors
        depth = logn - 1
        f, g, F, G, _ = depth_inputs(f0, g0, logn, depth)
        zero = [0] * len(f)
        red = reducer(zero, zero, F, G, logn, depth)
        if red.result != "reduction":
            raise SystemExit(f"the zero case of logn {logn} is not a reduction reject")
        names.append(write(out, f"logn{logn}_depth{depth}_nan", red))
        # f far below its bit range gives factors beyond 2^31
        depth = max(range(logn), key=lambda d: schedule.plan(logn).rows[d].lo)
        if schedule.plan(logn).rows[depth].lo > DIGIT_BITS + 1:
            f, g, F, G, _ = depth_inputs(f0, g0, logn, depth)
            small = [1] + [0] * (len(f) - 1)
            big = [(1 << (schedule.plan(logn).rows[depth].big_bits - 1)) - 1] * len(F)
            red = reducer(small, [0] * len(g), big, G, logn, depth)
            if red.result != "reduction":
                raise SystemExit(f"the small case of logn {logn} is not a reduction reject")
            names.append(write(out, f"logn{logn}_depth{depth}_range", red))
    # cut off in the prologue and at points inside the steps, each followed by the whole case
    flushed = []
    for name, at in (("logn8_depth7", 40), ("logn8_depth7", 2500), ("logn8_depth0", 3000),
                     ("logn6_depth0", 1200)):
        if name in names:
            flushed += [f"flush {name} {at}", name]
    # a flush in each cycle of a whole case, each followed at once by the case again
    if sweep and sweep[0] in names:
        flushed.append(f"sweep {sweep[0]} {sweep[1]} {sweep[2]}")
    (out / "cases.txt").write_text("".join(f"{n}\n" for n in names + flushed))
    (out.parent / "twiddles.hex").write_text(
        "".join(f"{f64_bits(re):016x}{f64_bits(im):016x}\n" for re, im in fm.twiddles()))


def write(out, name, red):
    row = red.row
    bases = place(red.logm, row.fg_words, row.big_words)
    case = Case(name)
    emit(case, red, bases)
    case.lines.append("end")
    (out / f"{name}.txt").write_text("\n".join(case.lines) + "\n")
    return name


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--logn", type=int, nargs="+", default=list(range(2, 9)))
    parser.add_argument("--sweep", nargs=3, metavar=("CASE", "FIRST", "LAST"),
                        help="flush CASE after each count of cycles from FIRST to LAST")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    build(args.out, args.seed, args.logn, args.sweep)


if __name__ == "__main__":
    main()
