import math
import random

import numpy as np

from . import fpmath
from .consts import Q, params
from .ntt import is_invertible


class SolveError(Exception):
    pass


# negacyclic integer polynomials

def _bits(values):
    return max((abs(v).bit_length() for v in values), default=0)


def _offset(count, size):
    return int.from_bytes((1 << (8 * size - 1)).to_bytes(size, "little") * count, "little")


def poly_mul(a, b):
    # kronecker substitution on byte-aligned digits, then fold mod x^n + 1
    n = len(a)
    size = (_bits(a) + _bits(b) + n.bit_length() + 2 + 7) // 8
    half_range = 1 << (8 * size - 1)
    pa = int.from_bytes(b"".join((x + half_range).to_bytes(size, "little") for x in a), "little")
    pb = int.from_bytes(b"".join((x + half_range).to_bytes(size, "little") for x in b), "little")
    pa -= _offset(n, size)
    pb -= _offset(n, size)
    data = (pa * pb + _offset(2 * n, size)).to_bytes(2 * n * size, "little")
    full = [int.from_bytes(data[k:k + size], "little") - half_range for k in range(0, 2 * n * size, size)]
    return [full[k] - full[k + n] for k in range(n)]


def galois_conjugate(a):
    return [c if k % 2 == 0 else -c for k, c in enumerate(a)]


def field_norm(a):
    # N(a)(y) = a_even(y)^2 - y a_odd(y)^2
    even = a[0::2]
    odd = a[1::2]
    e2 = poly_mul(even, even)
    o2 = poly_mul(odd, odd)
    shifted = [-o2[-1]] + o2[:-1]
    return [x - y for x, y in zip(e2, shifted)]


def lift(a):
    result = [0] * (2 * len(a))
    result[0::2] = a
    return result


def xgcd(a, b):
    x0, y0, x1, y1 = 1, 0, 0, 1
    while b != 0:
        quotient, remainder = divmod(a, b)
        a, b = b, remainder
        x0, x1 = x1, x0 - quotient * x1
        y0, y1 = y1, y0 - quotient * y1
    return a, x0, y0


# floating-point helpers for babai reduction (numpy, not the engine order)

def _evaluate(values):
    n = len(values)
    twist = np.exp(-1j * np.pi * np.arange(n) / n)
    return np.fft.fft(np.asarray(values, dtype=float) * twist)


def _interpolate(spectrum):
    n = len(spectrum)
    twist = np.exp(1j * np.pi * np.arange(n) / n)
    return (np.fft.ifft(spectrum) * twist).real


def _top_bits(values, shift):
    if shift <= 0:
        return values
    return [v >> shift for v in values]


def reduce(f, g, F, G):
    # babai rounding on the top 53 bits; each pass takes off up to 24 bits
    size = max(53, _bits(f), _bits(g))
    fa = _evaluate(_top_bits(f, size - 53))
    ga = _evaluate(_top_bits(g, size - 53))
    denominator = fa * np.conj(fa) + ga * np.conj(ga)
    while True:
        big = max(53, _bits(F), _bits(G))
        if big < size:
            break
        Fa = _evaluate(_top_bits(F, big - 53))
        Ga = _evaluate(_top_bits(G, big - 53))
        numerator = Fa * np.conj(fa) + Ga * np.conj(ga)
        step = min(big - size, 24)
        quotient = _interpolate(numerator / denominator) * float(1 << step)
        k = [int(round(v)) for v in quotient]
        if not any(k):
            break
        shift = big - size - step
        fk = poly_mul(f, k)
        gk = poly_mul(g, k)
        F = [x - (y << shift) for x, y in zip(F, fk)]
        G = [x - (y << shift) for x, y in zip(G, gk)]
    return F, G


def ntru_solve(f, g, q=Q):
    n = len(f)
    if n == 1:
        d, u, v = xgcd(f[0], g[0])
        if d != 1:
            raise SolveError("gcd of the resultants is %d" % d)
        return [-q * v], [q * u]
    fp, gp = ntru_solve(field_norm(f), field_norm(g), q)
    F = poly_mul(lift(fp), galois_conjugate(g))
    G = poly_mul(lift(gp), galois_conjugate(f))
    return reduce(f, g, F, G)


# key generation

def _gaussian_table(sigma):
    limit = int(math.ceil(12 * sigma)) + 1
    weights = [math.exp(-(k * k) / (2 * sigma * sigma)) for k in range(-limit, limit + 1)]
    total = sum(weights)
    cumulative = []
    running = 0.0
    for w in weights:
        running += w / total
        cumulative.append(running)
    return -limit, cumulative


def _sample_poly(rng, n, table):
    offset, cumulative = table
    coefs = []
    for _ in range(n):
        u = rng.random()
        lo, hi = 0, len(cumulative) - 1
        while lo < hi:
            mid = (lo + hi) // 2
            if cumulative[mid] < u:
                lo = mid + 1
            else:
                hi = mid
        coefs.append(offset + lo)
    return coefs


def gram_schmidt_norm(f, g, q=Q):
    # max of |(g, -f)| and |(q f* / (f f* + g g*), q g* / (f f* + g g*))|
    first = math.sqrt(sum(x * x for x in f) + sum(x * x for x in g))
    fa = _evaluate(f)
    ga = _evaluate(g)
    denominator = (fa * np.conj(fa) + ga * np.conj(ga)).real
    ft = _interpolate(q * np.conj(fa) / denominator)
    gt = _interpolate(q * np.conj(ga) / denominator)
    second = math.sqrt(float(np.sum(ft * ft) + np.sum(gt * gt)))
    return max(first, second)


def parity_ok(f, g, parity):
    odd_f = sum(f) % 2 == 1
    odd_g = sum(g) % 2 == 1
    if parity == "one":
        return odd_f != odd_g
    if parity == "both":
        return odd_f and odd_g
    if parity == "any":
        return odd_f or odd_g
    raise ValueError("parity must be one, both or any")


def leaves_in_range(f, g, F, G, logn):
    p = params(logn)
    b00 = fpmath.fft(fpmath.from_coefs(g), logn)
    b01 = fpmath.poly_neg(fpmath.fft(fpmath.from_coefs(f), logn))
    b10 = fpmath.fft(fpmath.from_coefs(G), logn)
    b11 = fpmath.poly_neg(fpmath.fft(fpmath.from_coefs(F), logn))
    g00, g01, g11 = fpmath.gram(b00, b01, b10, b11)
    tree = fpmath.normalize_tree(fpmath.ldl_tree(g00, g01, g11, logn), logn, p.inv_sigma)
    for leaf in fpmath.tree_leaves(tree, logn):
        if not math.isfinite(leaf):
            return False
        if leaf * p.sigma_min > 1.0 or leaf * p.sigma_max < 1.0:
            return False
    return True


def keygen(logn, seed=0, parity="one", q=Q):
    n = 1 << logn
    rng = random.Random("rfmodel-keygen-%d-%s" % (logn, seed))
    table = _gaussian_table(1.17 * math.sqrt(q / (2 * n)))
    limit = 1.17 * math.sqrt(q)
    while True:
        f = _sample_poly(rng, n, table)
        g = _sample_poly(rng, n, table)
        if not parity_ok(f, g, parity):
            continue
        if gram_schmidt_norm(f, g, q) > limit:
            continue
        if not is_invertible(f, q):
            continue
        try:
            F, G = ntru_solve(f, g, q)
        except SolveError:
            continue
        if max(_bits(F), _bits(G)) > 15:
            continue
        if not leaves_in_range(f, g, F, G, logn):
            continue
        return f, g, F, G


def check_ntru(f, g, F, G, q=Q):
    left = poly_mul(f, G)
    right = poly_mul(g, F)
    return all(a - b == (q if k == 0 else 0) for k, (a, b) in enumerate(zip(left, right)))
