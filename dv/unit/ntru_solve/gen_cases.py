#!/usr/bin/env python3
"""Write the cases of the rf_ntru solve testbench and the constant files it serves.

Candidates are drawn as KEYGEN draws them (rfmodel.keygen: the keygen stream, the base
key table and the candidate checks), from fixed seeds, and each one that passes the
checks is solved by rfmodel.keygen.solve with a kept trace. The case file holds f and g,
the result, every value of the trace in the word layout of the solver memory and, for a
key, F and G. The prime table, the schedule rows and the FFT twiddles come from the
model's constant image."""

import argparse
import random
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from rfmodel import consts  # noqa: E402
from rfmodel import keygen  # noqa: E402
from rfmodel import schedule  # noqa: E402

WORD_BITS = 31
DIGIT_MASK = (1 << WORD_BITS) - 1
MAX_LOGN = 10

# rf_solve_result_e and rf_ntru_trace_e
RESULTS = {"ok": 0, "gcd": 1, "size": 2, "FG range": 3, "reduction": 4}
TRACE_FG, TRACE_FG_TOP, TRACE_LIFT, TRACE_K, TRACE_STEP = range(5)

# reasons that end a candidate inside the solve
SOLVE_REASONS = ("gcd", "size", "reduction", "FG range")

# candidates rejected inside the solve, found by --search: logn, seed number, candidate
# index in its stream, reason. The generator solves them again and stops when the model
# gives another reason.
KNOWN_REJECTS = [
    (2, 1, 1, "gcd"),
    (2, 51, 2, "FG range"),
    (8, 32, 34, "reduction"),
    (9, 9, 6, "reduction"),
    (10, 47, 16, "gcd"),
    (10, 48, 32, "reduction"),
]

# no drawn candidate leaves a bound of the schedule, so the size path is reached with
# inputs far outside the candidate checks: logn, label, f, g, reason
CRAFTED = [
    (2, "crafted_descent_size", [30000, -30000, 30000, 1], [20000, 1, -20000, 20000], "size"),
]

# the counts the controller states in doc/architecture.rst, section Solve cycles, read from
# the document: the descent, the gcd with F and G of depth logn, the first lift (lift of depth
# logn - 1) and the final check from its table, a whole solve that ends at the gcd and the wipe
# from its text. The testbench forms the other lifts from the formula of that section.
ARCHITECTURE = ROOT / "doc" / "architecture.rst"


def solve_section():
    lines = ARCHITECTURE.read_text().splitlines()
    for k in range(len(lines) - 1):
        if lines[k] == "Solve cycles" and set(lines[k + 1]) == {"~"}:
            body = []
            for line in lines[k + 2:]:
                if body and set(line) == {"~"} and len(line) == len(body[-1]):
                    body.pop()
                    break
                body.append(line)
            return body
    raise SystemExit("%s has no section Solve cycles" % ARCHITECTURE)


def list_tables(lines):
    # rows of every list-table as lists of cell texts
    tables = []
    rows = None
    for line in lines:
        if line.startswith(".. list-table::"):
            rows = []
            tables.append(rows)
        elif rows is not None and line.startswith("   * - "):
            rows.append([line[7:].strip()])
        elif rows is not None and line.startswith("     - "):
            rows[-1].append(line[7:].strip())
        elif rows is not None and line.startswith("       ") and rows:
            rows[-1][-1] += " " + line.strip()
    return tables


def number(text):
    return int(text.replace(",", "")) if re.fullmatch(r"[0-9,]+", text) else None


def documented_cycles():
    body = solve_section()
    table = None
    for rows in list_tables(body):
        if rows and rows[0][:4] == ["logn", "Descent", "gcd", "First lift"] and "Final" in rows[0]:
            table = rows
    if table is None:
        raise SystemExit("no table of the controller phases in Solve cycles of %s" % ARCHITECTURE)
    final = table[0].index("Final")
    counts = {}
    for row in table[1:]:
        logn = number(row[0])
        values = [number(row[k]) for k in (1, 2, 3, final)]
        if logn is None or None in values:
            raise SystemExit("unparsed row %s in Solve cycles of %s" % (row, ARCHITECTURE))
        counts[logn] = {"descent": values[0], "gcd": values[1], "lift_%d" % (logn - 1): values[2],
                        "final": values[3]}
    text = " ".join(body)
    match = re.search(r"A solve that ends at the gcd takes ``gcd_end_cycles`` and the alignment, (.*?) without it",
                      re.sub(r"\s+", " ", text))
    if match is None:
        raise SystemExit("no gcd end counts in Solve cycles of %s" % ARCHITECTURE)
    for cycles, logn in re.findall(r"([0-9,]+) (?:cycles )?at logn ([0-9]+)", match.group(1)):
        counts.setdefault(int(logn), {})["gcd_end"] = number(cycles)
    match = re.search(r"sampled high, ([0-9,]+) cycles at ``MAX_LOGN`` 10", re.sub(r"\s+", " ", text))
    if match is None:
        raise SystemExit("no wipe count in Solve cycles of %s" % ARCHITECTURE)
    return counts, number(match.group(1))


def seed_bytes(logn, number):
    return bytes([number & 0xFF, (number >> 8) & 0xFF, logn, number >> 16]) + bytes(keygen.SEED_BYTES - 4)


def candidates(logn, number):
    # every candidate of one keygen stream, with f and g, in stream order
    table = keygen.key_table()
    stream = keygen.Stream(logn, seed_bytes(logn, number))
    index = 0
    while True:
        words = stream.words(2048)
        f = keygen.sample_poly(words[:1024], logn, table)
        g = keygen.sample_poly(words[1024:], logn, table)
        yield index, f, g
        index += 1


def solve(f, g, logn):
    trace = keygen.Trace(keep=True)
    try:
        F, G = keygen.solve(f, g, schedule.plan(logn), trace)
        reason, key = "ok", (F, G)
    except keygen.Reject as reject:
        reason, key = reject.reason, None
    return reason, key, trace.values


def negacyclic(a, b):
    # schoolbook product mod x^n + 1, apart from the model's own product
    n = len(a)
    out = [0] * n
    for i, x in enumerate(a):
        if x == 0:
            continue
        for j, y in enumerate(b):
            if i + j < n:
                out[i + j] += x * y
            else:
                out[i + j - n] -= x * y
    return out


def check_key(f, g, F, G, label):
    # the key must satisfy f G - g F = q
    left = negacyclic(f, G)
    right = negacyclic(g, F)
    if [x - y for x, y in zip(left, right)] != [consts.Q] + [0] * (len(f) - 1):
        raise SystemExit("%s: the model's F and G do not solve the NTRU equation" % label)


def passes_checks(f, g, logn):
    try:
        keygen.candidate_checks(f, g, logn)
    except keygen.Reject:
        return False
    return True


def to_words(value, count):
    # low words carry 31-bit digits, the top word the rest of the value in two's
    # complement, so a value beyond its bound shows as its truncation
    words = [(value >> (WORD_BITS * i)) & DIGIT_MASK for i in range(count - 1)]
    words.append((value >> (WORD_BITS * (count - 1))) & DIGIT_MASK)
    if value < 0:
        words[-1] |= 1 << 31
    return words


def planes(values, count):
    # plane i holds word i of every coefficient
    columns = [to_words(v, count) for v in values]
    return [columns[c][i] for i in range(count) for c in range(len(values))]


def pair_planes(values, count):
    # f and g, or F and G, each in planes of its own
    half = len(values) // 2
    return planes(values[:half], count) + planes(values[half:], count)


def trace_events(trace, logn):
    # the trace of the model in the order of the solve, as (kind, depth, step, words,
    # degree, centered, values); the value that fails its bound closes a size rejection
    plan = schedule.plan(logn)
    events = []
    fg = {}
    step = 0
    level = logn
    for name, level, values in trace:
        row = plan.rows[level]
        degree = row.degree
        if name == "fg":
            fg[level] = (row.fg_words, degree, values)
            continue
        if name == "FG":
            events.append([TRACE_FG_TOP, level, 0, row.FG_words, degree, False, values])
        elif name == "FG large":
            step = 0
            events.append([TRACE_LIFT, level, 0, row.big_words, degree, True, values])
        elif name == "k":
            events.append([TRACE_K, level, step, 2, degree, False, values])
        elif name == "FG step":
            events.append([TRACE_STEP, level, step, row.steps[step].after, degree, False, values])
            step += 1
        else:
            raise ValueError("unknown trace entry %s" % name)
    return fg, events, (level, step)


def write_case(out, number, logn, label, f, g, reason, key, trace, rng):
    fg, events, last = trace_events(trace, logn)
    last_fg = max(fg) if fg else 0
    tag = rng.getrandbits(8)
    out.append("case %d %d %d %d %s" % (number, logn, RESULTS[reason], tag, label))
    out.append("f " + " ".join(str(v) for v in f))
    out.append("g " + " ".join(str(v) for v in g))
    # a size rejection in the descent ends with the value that failed; the solver may
    # trace it or not
    size_in_descent = reason == "size" and not events
    for level in sorted(fg):
        words, degree, values = fg[level]
        optional = int(size_in_descent and level == last_fg)
        out.append("fg %d %d %d %d" % (level, words, degree, optional))
        out.append(" ".join("%08x" % w for w in pair_planes(values, words)))
    for index, (kind, level, step, words, degree, centered, values) in enumerate(events):
        optional = int(reason == "size" and index == len(events) - 1)
        out.append("event %d %d %d %d %d %d %d" % (kind, level, step, words, degree, int(centered),
                                                  optional))
        words = planes(values, words) if kind == TRACE_K else pair_planes(values, words)
        out.append(" ".join("%08x" % w for w in words))
    if reason == "reduction":
        # the factors of the step that fails hold zeros where they are out of range, and the
        # solver may trace them or not; they are not compared
        level, step = last
        degree = schedule.plan(logn).rows[level].degree
        out.append("event %d %d %d 2 %d 0 2" % (TRACE_K, level, step, degree))
        out.append(" ".join(["00000000"] * (2 * degree)))
    if key is not None:
        F, G = key
        out.append("key " + " ".join(str(v) for v in F + G))
    out.append("endcase")


def constant_files(out_dir):
    page = consts.keygen_image(consts.keygen_tables(MAX_LOGN), {"max_logn": MAX_LOGN})
    image = consts.image({"max_logn": MAX_LOGN})
    lines = []
    for j in range(consts.kg_primes_held(MAX_LOGN)):
        base = consts.CW_KG_PRIME + consts.CW_KG_PRIME_STRIDE * j
        words = [page.get(base + w, 0) for w in range(len(consts.KG_PRIME_FIELDS))]
        lines.append("".join("%08x" % w for w in reversed(words)))
    (out_dir / "primes.hex").write_text("\n".join(lines) + "\n")
    # schedule rows at index 16 (logn - 2) + depth, two fields a word
    lines = []
    for logn in range(consts.MIN_LOGN, MAX_LOGN + 1):
        for depth in range(16):
            if depth > logn:
                lines.append("f" * 48)
                continue
            base = (consts.CW_KG_SCHED + consts.CW_KG_SCHED_LOGN_STRIDE * (logn - consts.MIN_LOGN)
                    + consts.CW_KG_SCHED_STRIDE * depth)
            words = [page[base + w] for w in range(len(consts.KG_SCHED_FIELDS) // 2)]
            lines.append("".join("%08x" % w for w in reversed(words)))
    (out_dir / "sched.hex").write_text("\n".join(lines) + "\n")
    lines = []
    for k in range(1024):
        base = consts.CW_FFT_TW + 4 * k
        re = image[base] | image[base + 1] << 32
        im = image[base + 2] | image[base + 3] << 32
        lines.append("%016x%016x" % (re, im))
    (out_dir / "twiddles.hex").write_text("\n".join(lines) + "\n")


def cycle_file(out_dir, lognums):
    counts, wipe = documented_cycles()
    lines = []
    for logn in lognums:
        for phase, cycles in sorted(counts.get(logn, {}).items()):
            lines.append("%d %s %d" % (logn, phase, cycles))
    lines.append("0 wipe %d" % wipe)
    lines.append("end")
    (out_dir / "cycles.txt").write_text("\n".join(lines) + "\n")


def search(logn, limit, numbers):
    # the first candidates of each in-solve reason over the streams of the seed numbers
    found = {}
    passed = 0
    for number in numbers:
        for index, f, g in candidates(logn, number):
            if index >= 64:
                break
            if not passes_checks(f, g, logn):
                continue
            passed += 1
            reason, _, _ = solve(f, g, logn)
            if reason in SOLVE_REASONS and reason not in found:
                found[reason] = (number, index)
                print("logn %d seed %d candidate %d: %s" % (logn, number, index, reason), flush=True)
            if passed >= limit:
                return found, passed
    return found, passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--logn", type=int, nargs="+", default=[2, 3, 4, 5, 6, 7, 8])
    parser.add_argument("--keys", type=int, default=2, help="keys that solve, per logn up to 6")
    parser.add_argument("--large-keys", type=int, default=1, help="keys that solve, per logn from 7")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-rejects", action="store_true", help="leave out the known rejections")
    parser.add_argument("--search", type=int, default=0,
                        help="solve this many passing candidates per logn and print the in-solve rejections")
    args = parser.parse_args()

    if args.search:
        for logn in args.logn:
            found, passed = search(logn, args.search, range(args.seed, args.seed + 100000))
            missing = [r for r in SOLVE_REASONS if r not in found]
            print("logn %d: %d passing candidates solved, none rejected for %s" %
                  (logn, passed, ", ".join(missing) or "-"))
        return

    out_dir = Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    rng = random.Random(args.seed)
    out = []
    number = 0
    summary = []

    # keys: the accepted candidate of KEYGEN streams, with the solve rejections met before it
    for logn in args.logn:
        keys = 0
        stream = 1000 * args.seed + logn
        while keys < (args.keys if logn <= 6 else args.large_keys):
            result = keygen.generate(logn, seed_bytes(logn, stream))
            if result.status != "OK":
                raise SystemExit("logn %d seed %d: no key" % (logn, stream))
            reasons = {c.index: c.reason for c in result.candidates}
            for index, f, g in candidates(logn, stream):
                if index not in reasons:
                    break
                if reasons[index] not in SOLVE_REASONS + ("accepted",):
                    continue
                if not passes_checks(f, g, logn):
                    raise SystemExit("logn %d seed %d candidate %d: checks disagree" % (logn, stream, index))
                reason, key, trace = solve(f, g, logn)
                expected = "ok" if reasons[index] == "accepted" else reasons[index]
                if reason != expected:
                    raise SystemExit("logn %d seed %d candidate %d: solve gave %s, KEYGEN %s" %
                                     (logn, stream, index, reason, expected))
                if reason == "ok" and tuple(key) != tuple(result.key[2:]):
                    raise SystemExit("logn %d seed %d: key differs from KEYGEN" % (logn, stream))
                label = "seed%d_candidate%d_%s" % (stream, index, reason.replace(" ", "_"))
                if key is not None:
                    check_key(f, g, key[0], key[1], label)
                write_case(out, number, logn, label, f, g, reason, key, trace, rng)
                summary.append((logn, reason))
                number += 1
            keys += 1
            stream += 100

    # rejections found by the search, at the logn of this run
    if not args.no_rejects:
        for logn, stream, wanted, reason_wanted in KNOWN_REJECTS:
            if logn not in args.logn:
                continue
            for index, f, g in candidates(logn, stream):
                if index == wanted:
                    break
            if not passes_checks(f, g, logn):
                raise SystemExit("logn %d seed %d candidate %d fails the candidate checks" %
                                 (logn, stream, wanted))
            reason, key, trace = solve(f, g, logn)
            if reason != reason_wanted:
                raise SystemExit("logn %d seed %d candidate %d: solve gave %s, expected %s" %
                                 (logn, stream, wanted, reason, reason_wanted))
            label = "seed%d_candidate%d_%s" % (stream, wanted, reason.replace(" ", "_"))
            write_case(out, number, logn, label, f, g, reason, key, trace, rng)
            summary.append((logn, reason))
            number += 1

        for logn, label, f, g, reason_wanted in CRAFTED:
            if logn not in args.logn:
                continue
            reason, key, trace = solve(f, g, logn)
            if reason != reason_wanted:
                raise SystemExit("%s: solve gave %s, expected %s" % (label, reason, reason_wanted))
            write_case(out, number, logn, label, f, g, reason, key, trace, rng)
            summary.append((logn, reason))
            number += 1

    out.append("end")
    (out_dir / "cases.txt").write_text("\n".join(out) + "\n")
    constant_files(out_dir)
    cycle_file(out_dir, args.logn)
    for logn in args.logn:
        counts = {}
        for level, reason in summary:
            if level == logn:
                counts[reason] = counts.get(reason, 0) + 1
        print("logn %d: %s" % (logn, ", ".join("%d %s" % (c, r) for r, c in sorted(counts.items()))))


if __name__ == "__main__":
    main()
