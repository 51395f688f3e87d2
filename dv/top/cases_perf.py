#!/usr/bin/env python3
"""Cases and runner of the rf_falcon performance run (make perf).

Imported by gen_cases.py, this file adds small perf_sign and perf_load_key
cases to the ordinary case directory. Run on its own, it writes the full
message set in chunks, runs the chunks on parallel simulator processes and
writes the summary.
"""

import argparse
import concurrent.futures
import math
import os
import random
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen_cases  # noqa: E402
from gen_cases import OK, OP_SIGN, OP_VERIFY, engine, ntru, ntt  # noqa: E402

DEGREES = (9, 10)
MESSAGE_BYTES = 48
LOAD_KEYS = 4
SMOKE_MESSAGES = 2

# a chunk must fit the testbench's job table of 320 entries, at four jobs per message
CHUNK_MESSAGES = 50

# requirement targets: SIGN as a mean, VERIFY and LOAD_KEY for every job
TARGETS = {
    ("SIGN", 9): ("mean", 150_000),
    ("SIGN", 10): ("mean", 320_000),
    ("VERIFY", 9): ("max", 9_000),
    ("VERIFY", 10): ("max", 18_000),
    ("LOAD_KEY", 10): ("max", 600_000),
}


def perf_key(logn, label=0):
    return ntru.keygen(logn, seed="perf-key-%d-%d" % (logn, label))


def record_field(case, ident, field):
    names = ("id", "queue", "opcode", "logn", "slot", "half", "tag", "msg_addr", "msg_len", "key_addr",
             "sig_addr", "sig_len")
    for line in case.lines:
        words = line.split()
        if words[0] == "J" and int(words[1], 16) == ident:
            return int(words[1 + names.index(field)], 16)
    raise KeyError("no job record %d" % ident)


def sign_messages(case, first, count):
    # slot 0 holds the logn 10 key across both halves, slot 1 half 0 the logn 9 key
    places = {10: (0, 0), 9: (1, 0)}
    public = {}
    for logn in DEGREES:
        f, g, F, G = perf_key(logn)
        slot, half = places[logn]
        ident = case.load_key(0, slot, half, logn, key=(f, g, F, G))
        if not case.model.region_valid(slot, half):
            raise RuntimeError("perf key at logn %d fails the model's key checks (job %d)" % (logn, ident))
        h = ntt.public_key(f, g)
        public[logn] = (h, case.buffer(engine.encode_coefs(h, signed=False)))

    # every message and its TRNG block come from their own index, so a chunk reproduces its slice of the full set
    for index in range(first, first + count):
        for logn in DEGREES:
            slot, half = places[logn]
            case.rng = random.Random("perf-message-%d-%d" % (logn, index))
            msg, msg_addr = case.message(MESSAGE_BYTES)
            trng = case.trng_block()
            done, sig = case.model.sign_trng(slot, half, msg, trng)
            if done.status != OK:
                raise RuntimeError("model SIGN of perf message %d at logn %d ends %s" % (index, logn, done.name))
            ident = case._sign_job(0, OP_SIGN, slot, half, done, sig, msg, msg_addr)

            # the VERIFY reads the signature the SIGN has just written
            h, pk_addr = public[logn]
            sig_addr = record_field(case, ident, "sig_addr")
            status = case.model.verify(logn, h, msg, sig)[0].status
            case.job(0, OP_VERIFY, status, logn=logn, msg_addr=msg_addr, msg_len=len(msg), key_addr=pk_addr,
                     sig_addr=sig_addr, sig_len=len(sig),
                     reads=[(msg_addr, len(msg)), (pk_addr, 2 << logn), (sig_addr, len(sig))])
    case.param("messages", count)


def load_keys(case, count):
    for label in range(count):
        case.load_key(0, label % 2, 0, 10, key=perf_key(10, label))
    case.param("keys", count)


def default_build():
    return gen_cases.CFG == engine.DEFAULT_CFG


# the targets are stated for the default build, and a case for any other build only reports that
def perf_sign(case):
    if default_build():
        sign_messages(case, 0, SMOKE_MESSAGES)
    else:
        case.param("unsupported", 1)


def perf_load_key(case):
    if default_build():
        load_keys(case, 1)
    else:
        case.param("unsupported", 1)


TESTS = {
    "perf_sign": perf_sign,
    "perf_load_key": perf_load_key,
}


# full run

PERF_FIELDS = ("count", "sum", "min", "max", "port_sum", "mismatch")
VERILATOR_FOOTER = "- "


def plan_chunks(out, first_message, messages, chunk, keys):
    chunks = []
    for number in range(math.ceil(messages / chunk)):
        first = first_message + number * chunk
        count = min(chunk, first_message + messages - first)
        chunks.append(("perf_sign", os.path.join(out, "sign_%04d" % first), first, count,
                       count * 400_000 + 2_000_000))
    chunks.append(("perf_load_key", os.path.join(out, "load_key"), 0, keys, keys * 800_000 + 1_000_000))
    return chunks


def chunk_figures(test, count):
    if test == "perf_sign":
        return {("LOAD_KEY", 9): 1, ("LOAD_KEY", 10): 1, ("SIGN", 9): count, ("SIGN", 10): count,
                ("VERIFY", 9): count, ("VERIFY", 10): count}
    return {("LOAD_KEY", 10): count}


def write_chunk(out_dir, test, first, count, seed):
    os.makedirs(out_dir, exist_ok=True)
    case = gen_cases.Case(test, seed)
    if test == "perf_sign":
        sign_messages(case, first, count)
    else:
        load_keys(case, count)
    case.write(out_dir)
    image = gen_cases.consts.image(gen_cases.CFG)
    with open(os.path.join(out_dir, "const.txt"), "w") as out:
        for word in sorted(image):
            out.write("%x %08x\n" % (word, image[word]))
    return out_dir


def run_chunk(binary, out_dir, test, seed, watchdog):
    log_path = os.path.join(out_dir, test + ".log")
    start = time.time()
    with open(log_path, "w") as log:
        result = subprocess.run([binary, "+test=" + test, "+cases=" + out_dir, "+verilator+seed+%d" % seed,
                                 "+watchdog=%d" % watchdog], stdout=log, stderr=subprocess.STDOUT, cwd=out_dir)
    return log_path, result.returncode, time.time() - start


def parse_perf(words):
    op, logn = words[1], int(words[2])
    fields = {}
    for word in words[3:]:
        name, value = word.split("=", 1)
        if name in fields:
            raise ValueError("field %s twice" % name)
        fields[name] = int(value)
    if set(fields) not in (set(PERF_FIELDS), set(PERF_FIELDS) | {"waited"}):
        raise ValueError("fields %s" % ", ".join(sorted(fields)))
    return op, logn, fields


def parse_cycles(words):
    figures = {}
    if (len(words) - 2) % 4:
        raise ValueError("groups of four words expected")
    for index in range(2, len(words), 4):
        op, logn = words[index].split("/")
        values = dict(word.split("=", 1) for word in words[index + 1:index + 4])
        figures[(op, int(logn))] = (int(values["n"]), int(values["min"]), int(values["max"]))
    return figures


def check_figure(name, fields):
    count, total, low, high = fields["count"], fields["sum"], fields["min"], fields["max"]
    if count < 1 or low > high or not low * count <= total <= high * count:
        return "%s: count %d, sum %d, min %d and max %d do not agree" % (name, count, total, low, high)
    if fields["port_sum"] < total or (fields["port_sum"] > total and fields["waited"] == 0):
        return "%s: port sum %d against cycle sum %d with %d jobs waiting" % (name, fields["port_sum"], total,
                                                                             fields["waited"])
    return None


def parse_log(log_path, returncode, test, count):
    figures = {}
    cycles = None
    passed = None
    problems = []
    errors = []
    unparsed = []
    with open(log_path, errors="replace") as log:
        for line in log:
            words = line.split()
            try:
                if line.startswith("PERF "):
                    op, logn, fields = parse_perf(words)
                    if (op, logn) in figures:
                        raise ValueError("second line for %s at logn %d" % (op, logn))
                    figures[(op, logn)] = fields
                elif line.startswith("CYCLES "):
                    cycles = {} if words[2:] == ["none"] else parse_cycles(words)
                elif line.startswith("TEST PASSED "):
                    name, jobs, simulated = words[2], int(words[3].lstrip("(")), int(words[5])
                    if name != test or words[4] != "jobs," or words[6] != "cycles)":
                        raise ValueError("not of this chunk")
                    passed = (jobs, simulated)
                elif line.startswith(("ERROR", "TEST FAILED", "%Error", "%Fatal", "%Warning")):
                    errors.append(line.strip())
                elif not line.startswith(("perf: ", VERILATOR_FOOTER)) and line.strip():
                    raise ValueError("unknown line")
            except (ValueError, IndexError, KeyError) as reason:
                unparsed.append("%s (%s)" % (line.strip(), reason))

    name = os.path.relpath(log_path, os.path.dirname(os.path.dirname(log_path)))
    if passed is None:
        problems.append("%s: no TEST PASSED line%s, so the chunk failed, was stopped or is still running" % (
            name, ", exit %d" % returncode if returncode else ""))
    elif returncode:
        problems.append("%s: exit %d after TEST PASSED" % (name, returncode))
    problems += ["%s: %s" % (name, line) for line in errors[:4]]
    problems += ["%s: unparsed line %s" % (name, line) for line in unparsed[:4]]
    for kind, found in (("error lines", errors), ("unparsed lines", unparsed)):
        if len(found) > 4:
            problems.append("%s: %d more %s" % (name, len(found) - 4, kind))

    # older logs count a waited job as a mismatch. Read that field of a passing chunk as its waited jobs, because
    # there the testbench has already failed every job that did not wait and whose count differs from the ports.
    for key, fields in figures.items():
        if "waited" not in fields:
            fields["waited"] = fields["mismatch"] if passed is not None else 0
            fields["mismatch"] = 0

    expected = chunk_figures(test, count)
    for key in sorted(set(expected) | set(figures)):
        label = "%s: %s at logn %d" % (name, key[0], key[1])
        fields = figures.get(key)
        if fields is None:
            if passed is not None:
                problems.append("%s: no PERF line" % label)
            continue
        if key not in expected or fields["count"] != expected[key]:
            problems.append("%s: %d jobs, %d expected" % (label, fields["count"], expected.get(key, 0)))
        problem = check_figure(label, fields) if passed is not None else None
        if problem:
            problems.append(problem)
        if cycles is not None and cycles.get(key) != (fields["count"], fields["min"], fields["max"]):
            problems.append("%s: CYCLES line gives %s" % (label, cycles.get(key)))
    if passed is not None:
        if cycles is None:
            problems.append("%s: no CYCLES line" % name)
        if passed[0] != sum(expected.values()):
            problems.append("%s: %d jobs in the case, %d expected" % (name, passed[0], sum(expected.values())))
    return figures, problems, passed[1] if passed else 0


def summarize(results, messages, keys):
    totals = {}
    problems = []
    simulated = 0
    for log_path, returncode, test, count in results:
        if not os.path.exists(log_path):
            problems.append("%s: no log, the chunk did not run to its end" % os.path.relpath(
                log_path, os.path.dirname(os.path.dirname(log_path))))
            continue
        figures, found, cycles = parse_log(log_path, returncode, test, count)
        problems += found
        simulated += cycles
        for key, fields in figures.items():
            entry = totals.setdefault(key, {"count": 0, "sum": 0, "port_sum": 0, "waited": 0, "mismatch": 0,
                                            "min": None, "max": None})
            for name in ("count", "sum", "port_sum", "waited", "mismatch"):
                entry[name] += fields[name]
            entry["min"] = fields["min"] if entry["min"] is None else min(entry["min"], fields["min"])
            entry["max"] = fields["max"] if entry["max"] is None else max(entry["max"], fields["max"])

    wanted = {("SIGN", 9): messages, ("SIGN", 10): messages, ("VERIFY", 9): messages,
              ("VERIFY", 10): messages, ("LOAD_KEY", 10): keys}
    lines = ["%-9s %4s %6s %12s %10s %10s %12s %7s  %s" % ("job", "logn", "count", "mean", "min", "max",
                                                              "port mean", "waited", "target")]
    waited = 0
    for op, logn in sorted(set(totals) | set(wanted)):
        entry = totals.get((op, logn))
        if entry is None or entry["count"] == 0:
            problems.append("no figure for %s at logn %d" % (op, logn))
            continue
        mean = entry["sum"] / entry["count"]
        port_mean = entry["port_sum"] / entry["count"]
        verdict = ""
        if (op, logn) in TARGETS:
            kind, limit = TARGETS[(op, logn)]
            value = mean if kind == "mean" else entry["max"]
            verdict = "%s at most %d, %s" % (kind, limit, "met" if value <= limit else "MISSED")
            if value > limit:
                problems.append("%s at logn %d: %s %.1f above the target %d" % (op, logn, kind, value, limit))
        if (op, logn) in wanted and entry["count"] < wanted[(op, logn)]:
            problems.append("%s at logn %d: %d jobs measured, %d expected" % (op, logn, entry["count"],
                                                                              wanted[(op, logn)]))
        if entry["mismatch"]:
            problems.append("%s at logn %d: cycles differ from the ports in %d of the jobs that did not wait" % (
                op, logn, entry["mismatch"]))
        waited += entry["waited"]
        lines.append("%-9s %4d %6d %12.1f %10d %10d %12.1f %7d  %s" % (
            op, logn, entry["count"], mean, entry["min"], entry["max"], port_mean, entry["waited"], verdict))
    if waited:
        lines += ["", "%d jobs waited in their head buffer. The run posts one job at a time, so each waited only "
                  "for the wipe after the job before it. Their cycles leave the waiting out by rule, and the "
                  "testbench checked each count to lie between the descriptor fetch time and the interval at the "
                  "ports." % waited]
    return lines, problems, simulated


def report(out, header, lines, problems):
    text = header + [""] + lines + [""] + (["FAILED"] + problems if problems else
                                           ["every job completed as the model expects"])
    with open(os.path.join(out, "summary.txt"), "w") as summary:
        summary.write("\n".join(text) + "\n")
    print("\n".join(text))
    return 1 if problems else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--binary")
    parser.add_argument("--out", required=True)
    parser.add_argument("--messages", type=int, default=1000, help="messages per degree")
    parser.add_argument("--first", type=int, default=0, help="index of the first message")
    parser.add_argument("--keys", type=int, default=LOAD_KEYS, help="LOAD_KEY jobs at logn 10")
    parser.add_argument("--jobs", type=int, default=2, help="parallel processes")
    parser.add_argument("--chunk", type=int, default=CHUNK_MESSAGES, help="messages per degree in one simulation")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--summarize", "--summary-only", action="store_true",
                        help="run nothing and summarize the chunk logs that these options name under --out")
    args = parser.parse_args()
    if min(args.messages, args.jobs, args.keys, args.chunk) < 1 or args.chunk > CHUNK_MESSAGES:
        raise SystemExit("messages, keys, jobs and chunk must be at least 1, and chunk at most %d" % CHUNK_MESSAGES)
    out = os.path.abspath(args.out)
    chunks = plan_chunks(out, args.first, args.messages, args.chunk, args.keys)
    target = "perf-summary" if args.summarize else "perf"
    header = ["make %s: messages %d to %d of %d bytes per degree, %d LOAD_KEY jobs at logn 10, %d chunks" % (
        target, args.first, args.first + args.messages - 1, MESSAGE_BYTES, args.keys, len(chunks)),
        "cycles from the completion entry, port mean from descriptor AR to completion AW in the testbench"]

    if args.summarize:
        if not os.path.isdir(out):
            raise SystemExit("no folder %s" % out)
        results = [(os.path.join(path, test + ".log"), 0, test, count) for test, path, _, count, _ in chunks]
        lines, problems, simulated = summarize(results, args.messages, args.keys)
        header.append("summarized from the chunk logs under %s, %d cycles simulated" % (out, simulated))
        return report(out, header, lines, problems)

    if not args.binary or not os.path.exists(args.binary):
        raise SystemExit("no testbench binary %s" % args.binary)
    binary = os.path.abspath(args.binary)

    start = time.time()
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        written = [pool.submit(write_chunk, path, test, first, count, args.seed)
                   for test, path, first, count, _ in chunks]
        for future in written:
            future.result()
    print("perf: wrote %d chunks in %.0f s" % (len(chunks), time.time() - start), flush=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        runs = {pool.submit(run_chunk, binary, path, test, args.seed, watchdog): (test, count)
                for test, path, _, count, watchdog in chunks}
        for future in concurrent.futures.as_completed(runs):
            log_path, returncode, seconds = future.result()
            print("perf: %s exit %d after %.0f s" % (log_path, returncode, seconds), flush=True)
            results.append((log_path, returncode) + runs[future])

    lines, problems, simulated = summarize(results, args.messages, args.keys)
    header.append("%d processes, seed %d, %d cycles simulated in %.0f s of wall-clock time" % (
        args.jobs, args.seed, simulated, time.time() - start))
    return report(out, header, lines, problems)


if __name__ == "__main__":
    sys.exit(main())
