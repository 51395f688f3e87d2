#!/usr/bin/env python3
"""draw and run one-line rtl faults (deliberate test bugs, applied to copies only)"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "unit", "kind", "scope", "region", "file", "line", "old", "new", "test", "waiver"]
SCOPES = ("unit", "top")

# paths between units, drawn by file and line range for the top-level run
REGIONS = {
    "seq_share": [("rtl/seq/rf_seq.sv", 143, 705)],
    "fctx_arb": [("rtl/top/rf_fctx.sv", 127, 769)],
    "cycle_count": [("rtl/hostq/rf_hostq.sv", 445, 510), ("rtl/hostq/rf_hostq_cpl.sv", 90, 140)],
    "cpl_writer": [("rtl/hostq/rf_hostq_cpl.sv", 90, 155)],
    "abort_wipe": [("rtl/top/rf_fctx_job.sv", 1, 246), ("rtl/keyx/rf_key_regions.sv", 58, 140)],
    "dma_mux": [("rtl/dma/rf_dma_rd.sv", 96, 300), ("rtl/dma/rf_dma_wr.sv", 128, 420)],
    "det_seed": [("rtl/sign/rf_sign_front.sv", 140, 480)],
}
# these paths share their lines with other logic, so only their own lines are drawn
REGION_MATCH = {"det_seed": r"seed|\bdet\b|\bs_", "cycle_count": r"origin|\bnow\b|elapsed|cycles"}

# fixed operator list, tried in a seeded order for each drawn line
OPERATORS = [
    ("eq_to_ne", r" == ", " != "),
    ("ne_to_eq", r" != ", " == "),
    ("and_to_or", r" && ", " || "),
    ("or_to_and", r" \|\| ", " && "),
    ("add_to_sub", r" \+ ", " - "),
    ("sub_to_add", r" - ", " + "),
    ("lt_to_gt", r" < ", " > "),
    ("gt_to_lt", r" > ", " < "),
    ("bitand_to_bitor", r" & ", " | "),
    ("bitor_to_bitand", r" \| ", " & "),
    ("xor_to_or", r" \^ ", " | "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"\(!", "("),
    ("shl_to_shr", r" << ", " >> "),
    ("shr_to_shl", r" >> ", " << "),
]

CONTROL = re.compile(
    r"\b(if|case|state|valid|ready|busy|done|grant|start|last|full|empty|count|ptr|abort|owner)\b"
)
SKIP = re.compile(r"^\s*(//|`|assert|a_\w+\s*:|assume|cover|localparam|parameter|typedef|import|module|endmodule|input|output|logic|genvar|function|endfunction|return)")


# a row is killed only by a failing check of a simulation that ran, never by a tool or generator error
# run_tests.py shows only four lines of a failing test, so the testbench's own ERROR lines count too
SIM_FAILED = re.compile(r"TEST FAILED|%Error: |%Fatal: |watchdog|^\s*ERROR \[\d+\] ", re.MULTILINE)


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    for row in rows:
        row["scope"] = row.get("scope") or "unit"
        row["region"] = row.get("region") or ""
    return rows


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def in_assert_block(lines, index):
    for back in range(index, max(-1, index - 400), -1):
        text = lines[back]
        if "`ifndef SYNTHESIS" in text:
            return True
        if "`endif" in text and back != index:
            return False
    return False


def region_lines():
    return {tuple(item.split(":")) for region in REGIONS for item in region_candidates(region)}


def mutable(lines, index):
    text = lines[index]
    if SKIP.match(text) or in_assert_block(lines, index) or "$error" in lines[min(index + 1, len(lines) - 1)]:
        return None
    code = text.split("//")[0]
    if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
        return None
    return "control" if CONTROL.search(code) else "datapath"


def candidates(unit, kind):
    folder = os.path.join(ROOT, "rtl", unit)
    reserved = region_lines()
    found = []
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join("rtl", unit, name)
        lines = open(os.path.join(ROOT, path)).read().split("\n")
        for index in range(len(lines)):
            if (path, str(index + 1)) in reserved:
                continue
            if mutable(lines, index) == kind:
                found.append(f"{path}:{index + 1}")
    return found


def region_candidates(region):
    match = re.compile(REGION_MATCH[region]) if region in REGION_MATCH else None
    found = []
    for path, first, last in REGIONS[region]:
        lines = open(os.path.join(ROOT, path)).read().split("\n")
        for index in range(first - 1, min(last, len(lines))):
            if mutable(lines, index) is None:
                continue
            if match and not match.search(lines[index].split("//")[0]):
                continue
            found.append(f"{path}:{index + 1}")
    return found


def shuf(items, count, seed):
    source = subprocess.run(
        ["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt", "-pbkdf2"],
        input=b"\0" * 65536, capture_output=True, check=True).stdout
    source_path = os.path.join(ROOT, "build", "mutants", "random.bin")
    os.makedirs(os.path.dirname(source_path), exist_ok=True)
    with open(source_path, "wb") as handle:
        handle.write(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source_path}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.split("\n") if line]


def pick_operator(code, seed_text):
    order = sorted(OPERATORS, key=lambda op: sum(map(ord, seed_text + op[0])) % 97)
    for name, pattern, replacement in order:
        if re.search(pattern, code):
            return name, pattern, replacement
    return None


def make_row(item, unit, kind, region, test, next_id):
    path, line = item.split(":")
    text = open(os.path.join(ROOT, path)).read().split("\n")[int(line) - 1]
    code, _, comment = text.partition("//")
    chosen = pick_operator(code, item)
    if chosen is None:
        return None
    _, pattern, replacement = chosen
    mutated = re.sub(pattern, replacement, code, count=1) + (("//" + comment) if comment else "")
    return {"id": f"M{next_id:02d}", "unit": unit, "kind": kind, "scope": "top" if region else "unit",
            "region": region, "file": path,
            "line": line, "old": text.strip(), "new": mutated.strip(), "test": test, "waiver": ""}


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    if args.region:
        pool = [item for item in region_candidates(args.region) if tuple(item.split(":")) not in taken]
        for item in shuf(pool, args.count, f"{args.region}-{args.seed}"):
            path, line = item.split(":")
            lines = open(os.path.join(ROOT, path)).read().split("\n")
            unit = os.path.basename(os.path.dirname(path))
            row = make_row(item, unit, mutable(lines, int(line) - 1), args.region, args.test, next_id)
            if row:
                rows.append(row)
                next_id += 1
        write_table(rows)
        return
    for kind, count in (("control", args.control), ("datapath", args.datapath)):
        pool = [item for item in candidates(args.unit, kind) if tuple(item.split(":")) not in taken]
        for item in shuf(pool, count, f"{args.unit}-{kind}-{args.seed}"):
            row = make_row(item, args.unit, kind, "", args.test, next_id)
            if row:
                rows.append(row)
                next_id += 1
    write_table(rows)


def run_one(row, work, timeout, make_args):
    source = os.path.join(ROOT, row["file"])
    lines = open(source).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line gone", 0.0, 0.0
    copy = os.path.join(work, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    target = os.path.join(copy, row["file"])
    mutated = open(target).read().split("\n")
    indent = mutated[index][:len(mutated[index]) - len(mutated[index].lstrip())]
    mutated[index] = indent + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(mutated))
    build = os.path.join(copy, "build")
    start = time.monotonic()
    # the shell's times line gives the processor time of the row, the figure that a two-core run divides
    process = subprocess.Popen(["bash", "-c", 'make "$@"; status=$?; times; exit $status', "make", "-C", copy,
                                row["test"], f"BUILD={build}"] + make_args,
                               stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True, start_new_session=True)
    try:
        stdout, stderr = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        return "wall-clock timeout", time.monotonic() - start, 0.0
    seconds = time.monotonic() - start
    log = stdout + stderr
    cpu = 0.0
    times = re.findall(r"(\d+)m([\d.]+)s", stdout.strip().splitlines()[-1] if stdout.strip() else "")
    for minutes, secs in times:
        cpu += 60 * int(minutes) + float(secs)
    with open(os.path.join(work, row["id"] + ".log"), "w") as handle:
        handle.write(log)
    shutil.rmtree(copy, ignore_errors=True)
    if process.returncode == 0:
        return "survived", seconds, cpu
    if any(line.strip() == "BUILD FAILED" for line in log.splitlines()):
        return "no build", seconds, cpu
    if not SIM_FAILED.search(log):
        return "not run", seconds, cpu
    return "killed", seconds, cpu


def run(args):
    rows = [row for row in read_table()
            if (not args.only or row["id"] in args.only) and (args.only or row["scope"] == args.scope)]
    if not rows:
        print("no rows to run")
        print("MUTANTS FAILED")
        return 1
    # rows named on the command line run in that order, otherwise the longest rows start first
    if args.only:
        rows.sort(key=lambda row: args.only.index(row["id"]))
    else:
        rows.sort(key=lambda row: (row["scope"] != "top", row["test"] != "test-fctx"))
    work = os.path.join(ROOT, "build", "mutants")
    os.makedirs(work, exist_ok=True)
    failed = False
    total_cpu = 0.0
    begin = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_one, row, work, args.timeout, args.make_arg): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, seconds, cpu = future.result()
            total_cpu += cpu
            waived = bool(row["waiver"].strip())
            print(f"{row['id']} {row['unit']:8} {row['kind']:8} {row['test']:24} {seconds:6.0f} s {cpu:6.0f} s cpu {outcome}"
                  + (f" (waived: {row['waiver']})" if waived and outcome == "survived" else ""), flush=True)
            if outcome in ("line gone", "no build", "not run", "wall-clock timeout") or (outcome == "survived" and not waived):
                failed = True
    print(f"{len(rows)} rows in {time.monotonic() - begin:.0f} s, {total_cpu:.0f} s of processor time")
    waivers = sum(1 for row in read_table() if row["waiver"].strip())
    if waivers > 2:
        print("more than two waivers")
        failed = True
    print("MUTANTS FAILED" if failed else "MUTANTS PASSED")
    return 1 if failed else 0


def relocate(_args):
    """follow rows whose line moved or was reformatted; the fault itself is unchanged"""
    rows = read_table()
    for row in rows:
        path = os.path.join(ROOT, row["file"])
        lines = open(path).read().split("\n") if os.path.exists(path) else []
        index = int(row["line"]) - 1
        if index < len(lines) and lines[index].strip() == row["old"]:
            continue
        key = " ".join(row["old"].split())
        hits = [i for i, text in enumerate(lines) if " ".join(text.split()) == key]
        if not hits:
            # a split moves the line into another file of the same unit
            folder = os.path.dirname(row["file"])
            for name in sorted(os.listdir(os.path.join(ROOT, folder))):
                if not name.endswith(".sv"):
                    continue
                other = open(os.path.join(ROOT, folder, name)).read().split("\n")
                found = [i for i, text in enumerate(other) if " ".join(text.split()) == key]
                if found:
                    if hits:
                        hits = []
                        break
                    hits, lines = found, other
                    row["file"] = os.path.join(folder, name)
        if not hits:
            print(f"{row['id']}: line gone")
            continue
        # of several equal lines, the one nearest the old place is taken
        hits.sort(key=lambda hit: abs(hit - index))
        old_text = lines[hits[0]].strip()
        new_text = row["new"] if old_text == row["old"] else None
        for _, pattern, replacement in OPERATORS if new_text is None else []:
            code, _, comment = row["old"].partition("//")
            if re.sub(pattern, replacement, code, count=1) + (("//" + comment) if comment else "") == row["new"]:
                fresh_code, _, fresh_comment = old_text.partition("//")
                new_text = re.sub(pattern, replacement, fresh_code, count=1) + (
                    ("//" + fresh_comment) if fresh_comment else "")
                break
        if new_text is None:
            print(f"{row['id']}: operator not recognised")
            continue
        print(f"{row['id']}: line {row['line']} -> {hits[0] + 1}")
        row["line"] = str(hits[0] + 1)
        row["old"] = old_text
        row["new"] = new_text.strip()
    write_table(rows)
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw", help="append rows for one unit or one path between units")
    where = draw_parser.add_mutually_exclusive_group(required=True)
    where.add_argument("--unit")
    where.add_argument("--region", choices=sorted(REGIONS))
    draw_parser.add_argument("--count", type=int, default=1, help="rows of a region draw")
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--control", type=int, default=1)
    draw_parser.add_argument("--datapath", type=int, default=1)
    draw_parser.add_argument("--seed", default="1")
    run_parser = sub.add_parser("run", help="apply each row to a copy and run its test")
    sub.add_parser("relocate", help="follow rows whose line moved")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--scope", choices=SCOPES, default="unit")
    run_parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per row")
    run_parser.add_argument("--make-arg", action="append", default=[], help="variable passed to make")
    run_parser.add_argument("only", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "relocate":
        return relocate(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
