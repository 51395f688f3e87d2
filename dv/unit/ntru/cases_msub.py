"""NTRU_MSUB and NTRU_SUBSH cases of the rf_ntru_core testbench.

Expected values are Python integers: the negacyclic product k f summed term by term, shifted,
subtracted from y and written back as words of 31 bits modulo 2^(31 W), with the size flag of
the exact result against the bound. Widths and shifts follow the reduction steps of the solver
schedule, formed here from the table rows of doc/falcon_math.rst."""

OPS = {"msub": 10, "subsh": 11}
DIGIT_BITS = 31
DIGIT_MASK = (1 << DIGIT_BITS) - 1
ROW_WORDS = 4
ROWS = 2 << 10
FACTOR_LIMIT = (1 << 31) - 1
STEP_BITS = 25
SLACK_BITS = 10

# degree: (lifted bits, lo, hi, f, g words) of the depth of that degree at logn 10 and 9
SCHEDULE = {
    10: {1024: (40, 1, 4, 1), 512: (66, 4, 17, 1), 256: (105, 18, 31, 2), 128: (182, 44, 57, 2),
         64: (339, 93, 109, 4), 32: (651, 187, 215, 7), 16: (1263, 373, 422, 14),
         8: (2473, 748, 828, 27), 4: (4875, 1499, 1633, 53), 2: (9706, 3004, 3231, 105)},
    9: {512: (41, 1, 5, 1), 256: (66, 5, 18, 1), 128: (104, 18, 31, 2), 64: (182, 44, 57, 2),
        32: (340, 92, 110, 4), 16: (652, 183, 216, 7), 8: (1265, 368, 423, 14),
        4: (2476, 737, 830, 27), 2: (4918, 1478, 1635, 53)},
}


def steps(lifted, lo, hi):
    """(words, shift, bound after) of every reduction step of a depth"""
    bound, shift, out = lifted, lifted - lo, []
    while True:
        words = bound // DIGIT_BITS + 1
        bound = min(bound, shift + hi + SLACK_BITS)
        out.append((words, shift, bound))
        if shift == 0:
            return out
        shift = max(0, shift - STEP_BITS)


def words_of(value, words):
    """31-bit digits, the top word the 32-bit two's complement of the value above them"""
    out = [(value >> (DIGIT_BITS * i)) & DIGIT_MASK for i in range(words)]
    out[-1] = (value >> (DIGIT_BITS * (words - 1))) & 0xFFFFFFFF
    return out


def wrapped(value, words):
    """the value modulo 2^(31 words) as a two's complement of that width"""
    width = DIGIT_BITS * words
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def plane_rows(n):
    return max(1, n // ROW_WORDS)


def layout(values, words, n, noise):
    """word planes, each of max(1, n/4) rows; below four coefficients a plane fills one row
    and its unused words hold noise that must survive"""
    per = [words_of(v, words) for v in values]
    out = []
    for i in range(words):
        out += [per[c][i] for c in range(n)]
        if n < ROW_WORDS:
            out += noise[i * ROW_WORDS + n:(i + 1) * ROW_WORDS]
    return out


def noise_of(rng, words):
    return [rng.randrange(1 << 32) for _ in range(words * ROW_WORDS)]


def negacyclic(k, f):
    n = len(f)
    out = [0] * n
    for i, ki in enumerate(k):
        if ki == 0:
            continue
        for j, fj in enumerate(f):
            if i + j < n:
                out[i + j] += ki * fj
            else:
                out[i + j - n] -= ki * fj
    return out


def signed_random(rng, bits, count, extremes=True):
    top = 1 << bits
    special = [-top, top - 1, 0, -1, 1] if extremes else [0]
    return [rng.choice(special) if rng.random() < 0.15 else rng.randrange(-top, top)
            for _ in range(count)]


class Regions:
    """regions at random rows, so that operands start on any row and any bank"""

    def __init__(self, rng):
        self.rng = rng
        self.used = []

    def take(self, rows):
        for _ in range(1000):
            base = self.rng.randrange(0, ROWS - rows + 1)
            if all(base + rows <= b or base >= b + r for b, r in self.used):
                self.used.append((base, rows))
                return base
        raise SystemExit("msub cases do not fit the solver memory")


def line(name, logn, a, b, y, words, words2, bits, shift, size, after=0):
    return f"msub {OPS[name]} {logn} {a} {b} {y} {words} {words2} {bits} {shift} {size} {after}"


def msub_case(script, rng, logn, words, words2, bits, shift, kind, what, factor_bits=31, f_bits=None):
    """y - (k f) 2^shift. kind fit: every coefficient inside the bound, with the extremes;
    large: the same with k at full width and f narrowed to keep the product inside the bound;
    miss: one coefficient just outside it; wide: y and k at full width, so the product may leave
    the words of y"""
    n = 1 << logn
    f_bits = DIGIT_BITS * words2 - 1 if f_bits is None else f_bits
    if kind == "large":
        f_bits = min(f_bits, bits - 2 - shift - logn - 31)
    f = signed_random(rng, f_bits, n)
    frame = DIGIT_BITS * words - 1
    if kind == "wide":
        limit = FACTOR_LIMIT if factor_bits >= 31 else (1 << factor_bits) - 1
        k = [rng.choice([limit, -limit, 0, 1, -1]) if rng.random() < 0.2
             else rng.randrange(-limit, limit + 1) for _ in range(n)]
        y = signed_random(rng, frame, n)
    else:
        # a product of at most 2^(bits - 2), so that y = r + k f 2^shift fits its words
        room = bits - 2 - shift - f_bits - logn
        limit = min(FACTOR_LIMIT, (1 << room) - 1) if room >= 0 else 0
        if limit == 0:
            f = signed_random(rng, max(0, bits - 3 - shift - logn), n)
            limit = 1
        k = [rng.choice([limit, -limit, 0]) if rng.random() < 0.2
             else rng.randrange(-limit, limit + 1) for _ in range(n)]
        product = [p << shift for p in negacyclic(k, f)]
        reach = bits - 1 if bits == frame else bits
        r = signed_random(rng, reach, n)
        r = [min(max(v, -(1 << bits)), (1 << bits) - 1) for v in r]
        top = (1 << frame)
        inside = kind in ("fit", "large")
        for c in rng.sample(range(n), min(n, 2)):
            for edge in ((1 << bits) - 1, -(1 << bits)) if inside else ((1 << bits), -(1 << bits) - 1):
                if -top <= edge + product[c] < top:
                    r[c] = edge
                    break
        if kind == "miss" and not any(not -(1 << bits) <= v < (1 << bits) for v in r):
            for c in range(n):
                edge = (1 << bits) if product[c] < 0 else -(1 << bits) - 1
                if -top <= edge + product[c] < top:
                    r[c] = edge
                    break
        y = [v + p for v, p in zip(r, product)]
    result = [yc - (pc << shift) for yc, pc in zip(y, negacyclic(k, f))]
    size = int(any(not -(1 << bits) <= v < (1 << bits) for v in result))
    regions = Regions(rng)
    y_at = regions.take(words * plane_rows(n))
    f_at = regions.take(words2 * plane_rows(n))
    k_at = regions.take(2 * plane_rows(n))
    noise = noise_of(rng, words)
    k_words = layout(k, 2, n, noise_of(rng, 2))
    script.load(y_at, layout(y, words, n, noise))
    script.load(f_at, layout(f, words2, n, noise_of(rng, words2)))
    script.load(k_at, k_words)
    script.lines.append(line("msub", logn, f_at, k_at, y_at, words, words2, bits, shift, size))
    script.check(y_at, layout([wrapped(v, words) for v in result], words, n, noise), f"{what} size {size}")
    script.check(k_at, k_words, f"{what} factor unchanged")
    return size


def subsh_case(script, rng, logn, words, words2, bits, shift, kind, what):
    n = 1 << logn
    frame = DIGIT_BITS * words - 1
    if kind == "wide":
        b = signed_random(rng, DIGIT_BITS * words2 - 1, n)
        y = signed_random(rng, frame, n)
    else:
        b_bits = max(0, min(DIGIT_BITS * words2 - 1, bits - 2 - shift))
        b = signed_random(rng, b_bits, n)
        r = signed_random(rng, bits - 1 if bits == frame else bits, n)
        r = [min(max(v, -(1 << bits)), (1 << bits) - 1) for v in r]
        c = rng.randrange(n)
        edges = ((1 << bits) - 1, -(1 << bits)) if kind == "fit" else ((1 << bits), -(1 << bits) - 1)
        for edge in edges:
            if -(1 << frame) <= edge + (b[c] << shift) < (1 << frame):
                r[c] = edge
                break
        y = [v + (bc << shift) for v, bc in zip(r, b)]
    result = [yc - (bc << shift) for yc, bc in zip(y, b)]
    size = int(any(not -(1 << bits) <= v < (1 << bits) for v in result))
    regions = Regions(rng)
    y_at = regions.take(words * plane_rows(n))
    b_at = regions.take(words2 * plane_rows(n))
    noise = noise_of(rng, words)
    script.load(y_at, layout(y, words, n, noise))
    script.load(b_at, layout(b, words2, n, noise_of(rng, words2)))
    script.lines.append(line("subsh", logn, 0, b_at, y_at, words, words2, bits, shift, size))
    script.check(y_at, layout([wrapped(v, words) for v in result], words, n, noise), f"{what} size {size}")
    return size


def add_cases(script, rng, logns):
    sizes = []
    for logn in logns:
        n = 1 << logn
        for total, table in sorted(SCHEDULE.items()):
            if n not in table:
                continue
            lifted, lo, hi, fg_words = table[n]
            plan = steps(lifted, lo, hi)
            picks = [0, len(plan) - 1] if logn >= 9 else sorted({0, len(plan) // 2, len(plan) - 1})
            for t in picks:
                words, shift, bound = plan[t]
                tag = f"msub logn {logn} of {total} step {t}"
                kinds = ("fit", "wide") if logn >= 9 else ("fit", "miss", "wide")
                if logn <= 8 and bound - 2 - shift - logn - 31 >= 1:
                    kinds += ("large",)
                for kind in kinds:
                    sizes.append(msub_case(script, rng, logn, words, fg_words, bound, shift, kind,
                                           f"{tag} {kind}", f_bits=hi if kind != "wide" else None))
            if logn <= 8 or total == 10:
                words, shift, bound = plan[0]
                subsh_case(script, rng, logn, words, fg_words, bound, shift, "fit", f"subsh logn {logn} of {total}")
                if logn <= 8:
                    subsh_case(script, rng, logn, words, fg_words, bound, shift, "miss",
                               f"subsh miss logn {logn} of {total}")
                    subsh_case(script, rng, logn, words, fg_words, bound, shift, "wide",
                               f"subsh wide logn {logn} of {total}")
    if logns[0] <= 2:
        # degree 1: F = q v of the deepest depth at logn 10, with k = -q and y = 0
        for logn in (0, 1):
            msub_case(script, rng, logn, 209, 209, 6475, 0, "wide", f"msub logn {logn} wide words", factor_bits=14)
        # the largest shifts: near the top of 314 words, and past the words of y with the bound
        msub_case(script, rng, 1, 314, 105, 9705, 9700, "fit", "msub logn 1 shift 9700 fit", f_bits=3231)
        msub_case(script, rng, 1, 314, 105, 9705, 9700, "wide", "msub logn 1 shift 9700 wide")
        msub_case(script, rng, 2, 12, 3, 370, 365, "miss", "msub logn 2 shift 365 miss", f_bits=40)
        subsh_case(script, rng, 0, 5, 3, 150, 148, "wide", "subsh logn 0 shift 148 wide")
        subsh_case(script, rng, 3, 4, 2, 100, 0, "fit", "subsh logn 3 shift 0 fit")
        # flushes in the setup, the factor load, the slots and the drain, each followed by the
        # operation run whole and an NTRU_SUBSH right after it
        for logn, after in ((0, 2), (5, 6), (4, 53), (2, 40)):
            msub_flush(script, rng, logn, after)
    if not any(sizes) or all(sizes):
        raise SystemExit("msub cases need both fitting and failing results")


def msub_flush(script, rng, logn, after):
    """a flush after the given cycles, the operation run whole, then an NTRU_SUBSH on the same y
    right after its done, with no row access between them"""
    n = 1 << logn
    regions = Regions(rng)
    y_at = regions.take(3 * plane_rows(n))
    f_at = regions.take(2 * plane_rows(n))
    k_at = regions.take(2 * plane_rows(n))
    b_at = regions.take(2 * plane_rows(n))
    y = signed_random(rng, 90, n)
    f = signed_random(rng, 20, n)
    k = signed_random(rng, 30, n)
    b = signed_random(rng, 40, n)
    noise = noise_of(rng, 3)
    script.load(y_at, layout(y, 3, n, noise))
    script.load(f_at, layout(f, 2, n, noise_of(rng, 2)))
    script.load(k_at, layout(k, 2, n, noise_of(rng, 2)))
    script.load(b_at, layout(b, 2, n, noise_of(rng, 2)))
    script.lines.append(line("msub", logn, f_at, k_at, y_at, 3, 2, 92, 40, 0, after))
    script.load(y_at, layout(y, 3, n, noise))
    first = [yc - (pc << 40) for yc, pc in zip(y, negacyclic(k, f))]
    size = int(any(not -(1 << 92) <= v < (1 << 92) for v in first))
    script.lines.append(line("msub", logn, f_at, k_at, y_at, 3, 2, 92, 40, size))
    second = [wrapped(v, 3) - (bc << 50) for v, bc in zip(first, b)]
    size = int(any(not -(1 << 92) <= v < (1 << 92) for v in second))
    script.lines.append(line("subsh", logn, 0, b_at, y_at, 3, 2, 92, 50, size))
    script.check(y_at, layout([wrapped(v, 3) for v in second], 3, n, noise),
                 f"msub after flush at cycle {after} and subsh logn {logn}")


def msub_cut(script, rng, logn, cycles):
    """NTRU_MSUB cut off by a flush in each of its first cycles, each followed in the next cycle
    by the same operation on a copy of y"""
    n = 1 << logn
    regions = Regions(rng)
    victim_at = regions.take(3 * plane_rows(n))
    y_at = regions.take(3 * plane_rows(n))
    f_at = regions.take(2 * plane_rows(n))
    k_at = regions.take(2 * plane_rows(n))
    y = signed_random(rng, 90, n)
    f = signed_random(rng, 20, n)
    k = signed_random(rng, 30, n)
    noise = noise_of(rng, 3)
    script.load(f_at, layout(f, 2, n, noise_of(rng, 2)))
    script.load(k_at, layout(k, 2, n, noise_of(rng, 2)))
    result = [yc - (pc << 40) for yc, pc in zip(y, negacyclic(k, f))]
    size = int(any(not -(1 << 92) <= v < (1 << 92) for v in result))
    for after in range(cycles):
        script.load(victim_at, layout(y, 3, n, noise))
        script.load(y_at, layout(y, 3, n, noise))
        script.cut(after)
        script.lines.append(line("msub", logn, f_at, k_at, victim_at, 3, 2, 92, 40, 0))
        script.lines.append(line("msub", logn, f_at, k_at, y_at, 3, 2, 92, 40, size))
        script.check(y_at, layout([wrapped(v, 3) for v in result], 3, n, noise),
                     f"msub logn {logn} after a cut at cycle {after}")
