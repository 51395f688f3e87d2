#!/usr/bin/env python3
"""Memory map of the NTRU solve, written as the constant table rtl/ntru/rf_ntru_map_pkg.sv.

Every region of every phase is placed by first fit against the regions that are live in the
same phase, and the map is checked for overlap, alignment and capacity before it is written.
"""

import argparse
import os
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv", "model"))

from rfmodel import schedule  # noqa: E402
from rfmodel.consts import MAX_LOGN, MIN_LOGN  # noqa: E402

ROW_ADDR_W = MAX_LOGN + 1


def plane_rows(logm):
    return 1 << max(0, logm - 2)


def capacity(logn):
    # rows of the smallest build that runs logn, so one table serves MAX_LOGN 9 and 10
    return 1 << (max(logn, MAX_LOGN - 1) + 1)


class Region:
    def __init__(self, name, base, rows):
        self.name = name
        self.base = base
        self.rows = rows

    @property
    def end(self):
        return self.base + self.rows

    def overlaps(self, other):
        return self.rows and other.rows and self.base < other.end and other.base < self.end


class Planner:
    def __init__(self, logn):
        self.logn = logn
        self.limit = capacity(logn)
        self.peak = 0

    def place(self, name, rows, align, live, top=False, count=True):
        align = max(1, align)
        starts = range(0, self.limit - rows + 1, align)
        if top:
            starts = reversed(list(starts))
        for base in starts:
            region = Region(name, base, rows)
            if not any(region.overlaps(r) for r in live):
                if count:
                    self.peak = max(self.peak, sum(r.rows for r in live) + rows)
                return region
        raise SystemExit("logn %d: no room for %s (%d rows)" % (self.logn, name, rows))


def crt_rows(primes):
    return -(-primes // 4)


def plan(logn):
    rows = schedule.plan(logn).rows
    planner = Planner(logn)
    top = plane_rows(logn)
    fg0 = [Region("f0", 0, top), Region("g0", top, top)]

    # descent steps 1..logn
    descent = {}
    for e in range(1, logn + 1):
        row = rows[e]
        logm = logn - e
        size = row.fg_primes * plane_rows(logm)
        if e == 1:
            src = []
        else:
            prev = descent[e - 1]
            src = [prev["fg_f"], prev["fg_g"]]
        keep = []
        if e == logn and e >= 2:
            keep = [descent[e - 1]["fg_f"], descent[e - 1]["fg_g"]]
        live = fg0 + src
        res_f = planner.place("res_f", size, plane_rows(logm), live)
        res_g = planner.place("res_g", size, plane_rows(logm), live + [res_f])
        live = fg0 + src + [res_f, res_g]
        tw = planner.place("tw", plane_rows(max(2, logm + 1)), max(2, plane_rows(logm + 1)), live)
        scratch = planner.place("scratch", plane_rows(logm + 1), plane_rows(logm + 1), live + [tw])
        live = fg0 + keep + [res_f, res_g]
        p0 = planner.place("p0", crt_rows(row.fg_primes), 4, live)
        p1 = planner.place("p1", crt_rows(row.fg_primes), 4, live + [p0])
        fg_rows = row.fg_words * plane_rows(logm)
        descent[e] = {
            "res_f": res_f, "res_g": res_g, "tw": tw, "scratch": scratch, "p0": p0, "p1": p1,
            "fg_f": Region("fg_f", res_f.base, fg_rows), "fg_g": Region("fg_g", res_g.base, fg_rows),
        }

    def descent_regions(depth):
        out = []
        for e in range(1, depth + 1):
            d = descent[e]
            out += [d[k] for k in ("res_f", "res_g", "tw", "scratch", "p0", "p1")]
        return out

    # gcd and F, G of depth logn
    deep = rows[logn]
    held = [descent[logn - 1]["fg_f"], descent[logn - 1]["fg_g"]] if logn >= 2 else []
    rfrg = [descent[logn]["fg_f"], descent[logn]["fg_g"]]
    ascent = {}
    words_top = deep.FG_words
    fp = planner.place("fp", words_top, 1, fg0 + held + rfrg, top=True)
    gp = planner.place("gp", words_top, 1, fg0 + held + rfrg + [fp], top=True)
    # the gcd reads Rf and Rg in its first cycles and writes u and v in its last, so u and v
    # may take their rows
    live = fg0 + held + [fp, gp]
    u = planner.place("u", deep.fg_words, 1, live)
    v = planner.place("v", deep.fg_words, 1, live + [u])
    kq = planner.place("kq", 2, 1, live + [u, v])
    gcd = {"u": u, "v": v, "kq": kq, "fp": fp, "gp": gp}

    below_f, below_g = None, None
    for d in range(logn - 1, -1, -1):
        row = rows[d]
        below = rows[d + 1]
        logm = logn - d
        pr = plane_rows(logm)
        half = plane_rows(logm - 1)
        fg = [] if d == 0 else [descent[d]["fg_f"], descent[d]["fg_g"]]
        if d == logn - 1:
            fp, gp = gcd["fp"], gcd["gp"]
        else:
            rows_p = below.FG_words * half
            avoid = fg0 + [below_f, below_g] + descent_regions(d)
            fp = planner.place("fp", rows_p, half, avoid, top=True, count=False)
            gp = planner.place("gp", rows_p, half, avoid + [fp], top=True, count=False)
        regen = pr >= 2
        size = row.big_primes * pr
        live = fg0 + fg + [fp, gp]
        out_f = planner.place("out_f", size, pr, live)
        live_lift = live + [out_f]
        fb = planner.place("fb", pr, pr, live_lift)
        fa = planner.place("fa", half, half, live_lift + [fb])
        tw = planner.place("tw", 1, 2, live_lift + [fb, fa]) if not regen else Region("tw", 0, 0)
        live = fg0 + fg + [gp, out_f]
        pf0 = planner.place("pf0", crt_rows(row.big_primes), 4, live)
        pf1 = planner.place("pf1", crt_rows(row.big_primes), 4, live + [pf0])
        out_g = planner.place("out_g", size, pr, live + ([tw] if tw.rows else []))
        live = fg0 + fg + [gp, out_f, out_g] + ([tw] if tw.rows else [])
        gb = planner.place("gb", pr, pr, live)
        ga = planner.place("ga", half, half, live + [gb])
        live = fg0 + fg + [out_f, out_g]
        pg0 = planner.place("pg0", crt_rows(row.big_primes), 4, live)
        pg1 = planner.place("pg1", crt_rows(row.big_primes), 4, live + [pg0])
        k = planner.place("k", 2 * pr, pr, live)
        ascent[d] = {"fp": fp, "gp": gp, "out_f": out_f, "out_g": out_g, "fa": fa, "fb": fb,
                     "ga": ga, "gb": gb, "tw": tw, "pf0": pf0, "pf1": pf1, "pg0": pg0,
                     "pg1": pg1, "k": k}
        below_f = Region("F", out_f.base, row.FG_words * pr)
        below_g = Region("G", out_g.base, row.FG_words * pr)
        for name in ("fp", "gp"):
            r = ascent[d][name]
            if d < logn - 1 and (r.overlaps(below_f) or r.overlaps(below_g)):
                raise SystemExit("logn %d depth %d: %s overlaps the moved values" % (logn, d, name))
    return descent, gcd, ascent, planner.peak


SCHED_FIELDS = ("lo", "hi", "fg_words", "fg_primes", "lift_bits", "lift_words", "lift_primes",
                "kf_primes", "steps", "fg_big_bits", "fg_big_words", "gcd_steps")
DESCENT_FIELDS = ("res_f", "res_g", "tw", "scratch", "p0", "p1")
GCD_FIELDS = ("u", "v", "kq")
ASCENT_FIELDS = ("fp", "gp", "out_f", "out_g", "fa", "fb", "ga", "gb", "tw", "pf0", "pf1",
                 "pg0", "pg1", "k")


def emit(path):
    lines = []
    lines.append("// generated by scripts/ntru_map.py from the schedule of dv/model/rfmodel; "
                 "do not edit")
    lines.append("package rf_ntru_map_pkg;")
    lines.append("")
    lines.append("  typedef logic [%d:0] map_row_t;" % (ROW_ADDR_W - 1))
    lines.append("")
    for name, fields in (("descent", DESCENT_FIELDS), ("gcd", GCD_FIELDS),
                         ("ascent", ASCENT_FIELDS)):
        lines.append("  typedef struct packed {")
        for field in fields:
            lines.append("    map_row_t %s;" % field)
        lines.append("  } %s_map_t;" % name)
        lines.append("")
    plans = {logn: plan(logn) for logn in range(MIN_LOGN, MAX_LOGN + 1)}
    for name, fields, index in (("descent", DESCENT_FIELDS, 1), ("gcd", GCD_FIELDS, None),
                                ("ascent", ASCENT_FIELDS, 2)):
        if index is None:
            lines.append("  function automatic %s_map_t %s_map(logic [3:0] logn);" % (name, name))
        else:
            lines.append("  function automatic %s_map_t %s_map(logic [3:0] logn, logic [3:0] depth);"
                         % (name, name))
        lines.append("    %s_map_t m;" % name)
        lines.append("    m = '0;")
        # one small table per logn, so that no ROM of the synthesis spans every logn
        lines.append("    unique case (logn)")
        for logn, (descent, gcd, ascent, _) in plans.items():
            if index is None:
                values = ", ".join("%d'd%d" % (ROW_ADDR_W, gcd[f].base) for f in fields)
                lines.append("      4'd%d: m = '{%s};" % (logn, values))
                continue
            table = descent if index == 1 else ascent
            lines.append("      4'd%d: begin" % logn)
            lines.append("        unique case (depth)")
            for depth, regions in sorted(table.items()):
                values = ", ".join("%d'd%d" % (ROW_ADDR_W, regions[f].base) for f in fields)
                lines.append("          4'd%d: m = '{%s};" % (depth, values))
            lines.append("          default: m = '0;")
            lines.append("        endcase")
            lines.append("      end")
        lines.append("      default: m = '0;")
        lines.append("    endcase")
        lines.append("    return m;")
        lines.append("  endfunction")
        lines.append("")
    lines.append("  // schedule rows of doc/falcon_math.rst, as rf_const serves them")
    lines.append("  function automatic rf_pkg::rf_sched_t sched_of(int unsigned logn, int unsigned depth);")
    lines.append("    rf_pkg::rf_sched_t s;")
    lines.append("    s = '0;")
    lines.append("    unique case (16 * logn + depth)")
    for logn in range(MIN_LOGN, MAX_LOGN + 1):
        for row in schedule.plan(logn).rows:
            values = [row.lo, row.hi, row.fg_words, row.fg_primes, row.big_bits, row.big_words,
                      row.big_primes, row.kf_primes, row.step_count, row.FG_bits, row.FG_words,
                      row.gcd_steps]
            text = ", ".join("%s: 16'd%d" % (n, v) for n, v in zip(SCHED_FIELDS, values))
            lines.append("      %d: s = '{%s};" % (16 * logn + row.depth, text))
    lines.append("      default: s = '0;")
    lines.append("    endcase")
    lines.append("    return s;")
    lines.append("  endfunction")
    lines.append("")
    lines.append("  // most rows held at once in a solve of each logn")
    lines.append("  function automatic int unsigned map_peak(int unsigned logn);")
    lines.append("    unique case (logn)")
    for logn, (_, _, _, peak) in plans.items():
        lines.append("      %d: return %d;" % (logn, peak))
    lines.append("      default: return 0;")
    lines.append("    endcase")
    lines.append("  endfunction")
    lines.append("")
    lines.append("endpackage")
    # the RTL is kept in the Verible format, so the table is written through the formatter
    text = subprocess.run(["verible-verilog-format", "-"], input="\n".join(lines) + "\n",
                          capture_output=True, text=True, check=True).stdout
    with open(path, "w") as out:
        out.write(text)
    return plans


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(os.path.dirname(os.path.abspath(__file__)),
                                                      "..", "rtl", "ntru", "rf_ntru_map_pkg.sv"))
    parser.add_argument("--report", action="store_true")
    args = parser.parse_args()
    plans = emit(args.out)
    if args.report:
        for logn, (_, _, _, peak) in plans.items():
            print("logn %2d: peak %5d rows (%5d words) of %d rows" % (logn, peak, 4 * peak,
                                                                     capacity(logn)))


if __name__ == "__main__":
    main()
