import math

# cpython floats are binary64 with one rounding per operation and no fma,
# so each helper below is exactly one ieee operation

TWO63 = 9223372036854775808.0


def add(x, y):
    return x + y


def sub(x, y):
    return x - y


def mul(x, y):
    return x * y


def div(x, y):
    # python raises on a zero divisor where ieee gives an infinity or nan
    if y == 0.0:
        if x != x or x == 0.0:
            return math.nan
        return math.copysign(math.inf, x) * math.copysign(1.0, y)
    return x / y


def neg(x):
    return -x


def half(x):
    return x * 0.5


def sqrt(x):
    if x != x or x < 0.0:
        return math.nan
    return math.sqrt(x)


def i2f(value):
    result = float(value)
    if int(result) != value:
        raise ValueError("integer %d is not exact in binary64" % value)
    return result


def rint(x):
    # python round() on a float is round half to even
    return round(x)


def floor(x):
    return math.floor(x)


def trunc(x):
    return math.trunc(x)


# complex values are (re, im) tuples

def conj(a):
    return (a[0], -a[1])


def cadd(a, b):
    return (a[0] + b[0], a[1] + b[1])


def csub(a, b):
    return (a[0] - b[0], a[1] - b[1])


def chalf(a):
    return (a[0] * 0.5, a[1] * 0.5)


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def cmulj(a, b):
    return cmul(a, (b[0], -b[1]))


def norm2(a):
    return (a[0] * a[0] + a[1] * a[1], 0.0)


# twiddles

_gm = None


def rev10(k):
    return int(format(k, "010b")[::-1], 2)


def twiddles():
    global _gm
    if _gm is None:
        import mpmath
        table = []
        # cospi and sinpi give the exact zero at a quarter turn
        with mpmath.workprec(200):
            for k in range(1024):
                angle = mpmath.mpf(rev10(k)) / 1024
                table.append((float(mpmath.cospi(angle)), float(mpmath.sinpi(angle))))
        _gm = table
    return _gm


def invsqrt2():
    return twiddles()[2][0]


def invsqrt8():
    return half(invsqrt2())


# polynomial layout: n/2 complex entries, entry k = (f[k], f[k + n/2])

def from_coefs(coefs):
    hn = len(coefs) // 2
    return [(float(coefs[k]), float(coefs[k + hn])) for k in range(hn)]


def to_coefs(entries):
    return [e[0] for e in entries] + [e[1] for e in entries]


def fft(entries, logn):
    gm = twiddles()
    f = list(entries)
    hn = 1 << (logn - 1)
    t = hn
    m = 2
    for _ in range(1, logn):
        ht = t >> 1
        hm = m >> 1
        for i1 in range(hm):
            j1 = i1 * t
            s = gm[m + i1]
            for j in range(j1, j1 + ht):
                x = f[j]
                p = cmul(f[j + ht], s)
                f[j] = cadd(x, p)
                f[j + ht] = csub(x, p)
        t = ht
        m <<= 1
    return f


def ifft(entries, logn):
    gm = twiddles()
    f = list(entries)
    n = 1 << logn
    hn = n >> 1
    t = 1
    m = n
    for _ in range(logn, 1, -1):
        hm = m >> 1
        dt = t << 1
        i1 = 0
        j1 = 0
        while j1 < hn:
            s = conj(gm[hm + i1])
            for j in range(j1, j1 + t):
                x = f[j]
                y = f[j + t]
                f[j] = cadd(x, y)
                f[j + t] = cmul(csub(x, y), s)
            i1 += 1
            j1 += dt
        t = dt
        m = hm
    scale = math.ldexp(1.0, 1 - logn)
    return [(e[0] * scale, e[1] * scale) for e in f]


def split(entries, logn):
    if logn == 1:
        return [(entries[0][0], 0.0)], [(entries[0][1], 0.0)]
    gm = twiddles()
    hn = 1 << (logn - 1)
    qn = hn >> 1
    f0 = []
    f1 = []
    for u in range(qn):
        a = entries[2 * u]
        b = entries[2 * u + 1]
        f0.append(chalf(cadd(a, b)))
        f1.append(chalf(cmulj(csub(a, b), gm[u + hn])))
    return f0, f1


def merge(f0, f1, logn):
    if logn == 1:
        return [(f0[0][0], f1[0][0])]
    gm = twiddles()
    hn = 1 << (logn - 1)
    qn = hn >> 1
    f = [None] * hn
    for u in range(qn):
        a = f0[u]
        p = cmul(f1[u], gm[u + hn])
        f[2 * u] = cadd(a, p)
        f[2 * u + 1] = csub(a, p)
    return f


# pointwise operations

def poly_add(a, b):
    return [cadd(x, y) for x, y in zip(a, b)]


def poly_sub(a, b):
    return [csub(x, y) for x, y in zip(a, b)]


def poly_cmul(a, b):
    return [cmul(x, y) for x, y in zip(a, b)]


def poly_cmulj(a, b):
    return [cmulj(x, y) for x, y in zip(a, b)]


def poly_scale(a, constant):
    return [(x[0] * constant, x[1] * constant) for x in a]


def poly_neg(a):
    return [(-x[0], -x[1]) for x in a]


def poly_norm2(a):
    return [norm2(x) for x in a]


def tb0(t0, t1, z1, l10):
    return [cadd(cmul(csub(b, z), l), a) for a, b, z, l in zip(t0, t1, z1, l10)]


# leaf engine formulas at logn 2

def lsplit(a, b):
    w0 = half(add(a[0], b[0]))
    w1 = half(add(a[1], b[1]))
    c = csub(a, b)
    scale = invsqrt8()
    w2 = mul(add(c[0], c[1]), scale)
    w3 = mul(sub(c[1], c[0]), scale)
    return w0, w1, w2, w3


def lmerge(a, b):
    scale = invsqrt2()
    c_re = mul(sub(b[0], b[1]), scale)
    c_im = mul(add(b[0], b[1]), scale)
    return (add(a[0], c_re), add(a[1], c_im)), (sub(a[0], c_re), sub(a[1], c_im))


# trees: a node of logn >= 1 is (l10, left, right), l10 a list of n/2
# entries; a leaf (logn 0) is a float

def ldl_step(g00, g01, g11):
    m = add(mul(g00[0], g00[0]), mul(g00[1], g00[1]))
    m = div(1.0, m)
    bq = (mul(g00[0], m), mul(neg(g00[1]), m))
    mu = cmul(g01, bq)
    t = cmulj(mu, g01)
    return conj(mu), csub(g11, t)


def ldl(g00, g01, g11):
    l10 = []
    d11 = []
    for a, b, c in zip(g00, g01, g11):
        l, d = ldl_step(a, b, c)
        l10.append(l)
        d11.append(d)
    return l10, d11


def ldl_tree(g00, g01, g11, logn):
    if logn == 0:
        return g00[0][0]
    l10, d11 = ldl(g00, g01, g11)
    a0, a1 = split(g00, logn)
    b0, b1 = split(d11, logn)
    left = ldl_tree(a0, a1, a0, logn - 1)
    right = ldl_tree(b0, b1, b0, logn - 1)
    return (l10, left, right)


def normalize_tree(tree, logn, inv_sigma):
    if logn == 0:
        return mul(sqrt(tree), inv_sigma)
    l10, left, right = tree
    return (l10, normalize_tree(left, logn - 1, inv_sigma), normalize_tree(right, logn - 1, inv_sigma))


def tree_leaves(tree, logn):
    if logn == 0:
        return [tree]
    return tree_leaves(tree[1], logn - 1) + tree_leaves(tree[2], logn - 1)


def tree_size(logn):
    return (logn + 1) << logn


def tree_words(tree, logn):
    if logn == 0:
        return [tree]
    l10, left, right = tree
    return to_coefs(l10) + tree_words(left, logn - 1) + tree_words(right, logn - 1)


def gram(b00, b01, b10, b11):
    g00 = poly_add(poly_norm2(b00), poly_norm2(b01))
    g01 = poly_add(poly_cmulj(b00, b10), poly_cmulj(b01, b11))
    g11 = poly_add(poly_norm2(b10), poly_norm2(b11))
    return g00, g01, g11


# ffsampling; pair_fn(center0, center1, isigma) returns two integers

def _leaf_child(t, node, pair_fn):
    l10, leaf_a, leaf_b = node
    w0, w1, w2, w3 = t
    y2, y3 = pair_fn(w2, w3, leaf_b)
    y2 = i2f(y2)
    y3 = i2f(y3)
    x0, x1 = cadd(cmul((sub(w2, y2), sub(w3, y3)), l10[0]), (w0, w1))
    y0, y1 = pair_fn(x0, x1, leaf_a)
    return lmerge((i2f(y0), i2f(y1)), (y2, y3))


def ffsampling(t0, t1, tree, logn, pair_fn):
    l10, left, right = tree
    if logn == 2:
        z1 = list(_leaf_child(lsplit(t1[0], t1[1]), right, pair_fn))
        t = tb0(t0, t1, z1, l10)
        z0 = list(_leaf_child(lsplit(t[0], t[1]), left, pair_fn))
        return z0, z1
    a, b = split(t1, logn)
    z1a, z1b = ffsampling(a, b, right, logn - 1, pair_fn)
    z1 = merge(z1a, z1b, logn)
    t = tb0(t0, t1, z1, l10)
    c, d = split(t, logn)
    z0a, z0b = ffsampling(c, d, left, logn - 1, pair_fn)
    z0 = merge(z0a, z0b, logn)
    return z0, z1
