"""Conversion cases at 1 to 16 coefficients with the largest word and prime counts of the solver
schedule at each logn, on bases that are not multiples of four rows.

Below four coefficients a plane takes one row, coefficient c in word c and zero in the
others. Expected values are Python integers, as in gen_cases.py."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from rfmodel import schedule  # noqa: E402

DIGIT_BITS = 31
DIGIT_MASK = (1 << DIGIT_BITS) - 1
ROW_WORDS = 4
R = 1 << 32
ROWS = 2 << 10
SMALL_LOGN = 4


def plane_rows(logn):
    return max(1, (1 << logn) // ROW_WORDS)


def plane_words(values):
    """one plane in row order, padded to whole rows"""
    words = list(values)
    while len(words) % ROW_WORDS:
        words.append(0)
    return words


def digits(value, words, signed):
    out = [(value >> (DIGIT_BITS * i)) & DIGIT_MASK for i in range(words)]
    if signed:
        out[-1] = (value >> (DIGIT_BITS * (words - 1))) & 0xFFFFFFFF
    return out


def planes(values, words, signed):
    per = [digits(v, words, signed) for v in values]
    out = []
    for i in range(words):
        out += plane_words(per[c][i] for c in range(len(values)))
    return out


def centered_planes(values, words):
    out = []
    for i in range(words):
        row = []
        for v in values:
            word = (v >> (DIGIT_BITS * i)) & DIGIT_MASK
            if i == words - 1 and v < 0:
                word |= 1 << DIGIT_BITS
            row.append(word)
        out += plane_words(row)
    return out


class Rows:
    """regions of the solver memory, each at a chosen offset from a multiple of four rows"""

    def __init__(self, rng, logn):
        self.next = 0
        self.rng = rng
        self.step = 1 if logn <= 2 else 2 if logn == 3 else 4

    def take(self, rows):
        offset = self.rng.randrange(0, 4, self.step)
        base = (self.next + 3) // 4 * 4 + offset
        self.next = base + rows
        if self.next > ROWS:
            raise SystemExit("conversion cases do not fit the solver memory")
        return base


def residue_case(script, rng, prime, logn, words, flush_after=0):
    n = 1 << logn
    p = prime.p
    top = 1 << (DIGIT_BITS * words - 1)
    special = [v for v in (-top, top - 1, 0, -1, 1, p, -p) if -top <= v < top]
    values = [rng.choice(special) if rng.random() < 0.25 else rng.randrange(-top, top) for _ in range(n)]
    rows = Rows(rng, logn)
    a_at = rows.take(words * plane_rows(logn))
    y_at = rows.take(plane_rows(logn))
    script.prime(prime)
    script.load(a_at, planes(values, words, True))
    radix = (1 << DIGIT_BITS) * R % p
    if flush_after:
        script.flush("residue", logn, flush_after, a=a_at, y=y_at, words=words, radix=radix)
    script.op("residue", logn, a=a_at, y=y_at, words=words, radix=radix)
    script.check(y_at, plane_words(v % p for v in values), f"residue logn {logn} words {words}")


def crt_case(script, rng, primes, logn, bits, fit, in_place, over_residues):
    """the steps over the primes, then the centering against a bound of bits"""
    n = 1 << logn
    count = len(primes)
    product = 1
    for prime in primes:
        product *= prime.p
    half = (product - 1) // 2
    bound = 1 << bits
    if fit:
        special = [-bound, bound - 1, 0, -1, 1]
        values = [rng.choice(special) if rng.random() < 0.3 else rng.randrange(-bound, bound)
                  for _ in range(n)]
    else:
        special = [bound, -bound - 1, half, -half, bound - 1]
        values = [rng.choice(special) if rng.random() < 0.3 else rng.randrange(-half, half + 1)
                  for _ in range(n)]
        values[rng.randrange(n)] = rng.choice([bound, -bound - 1])
    words = bits // DIGIT_BITS + 1
    rows = Rows(rng, logn)
    a_at = rows.take(count * plane_rows(logn))
    x_at = a_at if over_residues else rows.take(count * plane_rows(logn))
    vector_rows = (count + ROW_WORDS - 1) // ROW_WORDS
    vectors = [rows.take(vector_rows), rows.take(vector_rows)]
    y_at = x_at if in_place else rows.take(words * plane_rows(logn))
    residues = []
    for prime in primes:
        residues += plane_words(v % prime.p for v in values)
    script.load(a_at, residues)
    step_product = 1
    for j, prime in enumerate(primes):
        p = prime.p
        crt = pow(step_product % p, -1, p) if j else 1
        script.prime(prime)
        script.op("crt", logn, a=a_at, b=vectors[j % 2], y=x_at, tw=vectors[(j + 1) % 2], words=j,
                  scale=crt * R % p, radix=(1 << DIGIT_BITS) * R % p)
        step_product *= p
    script.check(x_at, planes([v % product for v in values], count, False),
                 f"crt logn {logn} primes {count}")
    script.check(vectors[count % 2], plane_words(digits(product, count, False)),
                 f"prime product of {count}")
    size = int(any(not -bound <= v < bound for v in values))
    script.op("center", logn, a=x_at, b=vectors[count % 2], y=y_at, words=count, bits=bits, size=size)
    script.check(y_at, centered_planes(values, words),
                 f"center logn {logn} primes {count} bits {bits} size {size}")


def widest(plan, depth):
    """the largest residue word count, and the largest prime count with its bound, at a depth"""
    row = plan.rows[depth]
    words = max(row.fg_words, row.FG_words)
    if row.big_primes >= row.fg_primes:
        return words, row.big_primes, row.big_bits
    return words, row.fg_primes, row.hi


def conversion_cases(script, rng, logns, prime_class, prime_list):
    """for every logn of the run, each degree of its schedule up to 16 coefficients"""
    residue_primes = [prime_class(p) for p in prime_list(3)]
    cache = {}
    for index, solve_logn in enumerate(logns):
        plan = schedule.plan(solve_logn)
        for logn in range(min(SMALL_LOGN, solve_logn) + 1):
            depth = solve_logn - logn
            words, count, bits = widest(plan, depth)
            residue_case(script, rng, residue_primes[(index + logn) % 3], logn, words)
            if count == 0:
                continue
            if count not in cache:
                cache[count] = [prime_class(p) for p in prime_list(count)]
            crt_case(script, rng, cache[count], logn, bits, fit=True, in_place=logn % 2 == 0,
                     over_residues=(index + logn) % 2 == 0)
            # a bound below the values, with whole sign words above it
            low = rng.randrange(max(1, bits - 70), bits + 1)
            crt_case(script, rng, cache[count], logn, low, fit=False, in_place=logn % 2 == 1,
                     over_residues=False)
    # split chains cut off by a flush in their segment rounds and in their fold, then run whole
    residue_case(script, rng, residue_primes[0], 0, 209, flush_after=52)
    residue_case(script, rng, residue_primes[1], 1, 40, flush_after=75)
