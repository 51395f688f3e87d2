import math

# second implementation of the tree and ffsampling on flat word arrays, in the
# style of falcon's reference code, used only to cross-check fpmath

_gm = None


def _table():
    global _gm
    if _gm is None:
        import mpmath
        words = []
        with mpmath.workprec(160):
            for k in range(1024):
                angle = int(format(k, "010b")[::-1], 2)
                words.append(float(mpmath.cospi(mpmath.mpf(angle) / 1024)))
                words.append(float(mpmath.sinpi(mpmath.mpf(angle) / 1024)))
        _gm = words
    return _gm


def _mul(ar, ai, br, bi):
    return ar * br - ai * bi, ar * bi + ai * br


def fft(f, logn):
    gm = _table()
    f = list(f)
    n = 1 << logn
    hn = n >> 1
    t = hn
    m = 2
    for _ in range(1, logn):
        ht = t >> 1
        hm = m >> 1
        j1 = 0
        for i1 in range(hm):
            s_re, s_im = gm[2 * (m + i1)], gm[2 * (m + i1) + 1]
            for j in range(j1, j1 + ht):
                x_re, x_im = f[j], f[j + hn]
                y_re, y_im = _mul(f[j + ht], f[j + ht + hn], s_re, s_im)
                f[j], f[j + hn] = x_re + y_re, x_im + y_im
                f[j + ht], f[j + ht + hn] = x_re - y_re, x_im - y_im
            j1 += t
        t = ht
        m <<= 1
    return f


def ifft(f, logn):
    gm = _table()
    f = list(f)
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
            s_re, s_im = gm[2 * (hm + i1)], -gm[2 * (hm + i1) + 1]
            for j in range(j1, j1 + t):
                x_re, x_im = f[j], f[j + hn]
                y_re, y_im = f[j + t], f[j + t + hn]
                f[j], f[j + hn] = x_re + y_re, x_im + y_im
                f[j + t], f[j + t + hn] = _mul(x_re - y_re, x_im - y_im, s_re, s_im)
            i1 += 1
            j1 += dt
        t = dt
        m = hm
    scale = 2.0 ** (1 - logn)
    return [x * scale for x in f]


def split(f, logn):
    gm = _table()
    n = 1 << logn
    hn = n >> 1
    qn = hn >> 1
    f0 = [0.0] * hn
    f1 = [0.0] * hn
    f0[0] = f[0]
    f1[0] = f[hn]
    for u in range(qn):
        ar, ai = f[2 * u], f[2 * u + hn]
        br, bi = f[2 * u + 1], f[2 * u + 1 + hn]
        f0[u] = (ar + br) * 0.5
        f0[u + qn] = (ai + bi) * 0.5
        tr, ti = _mul(ar - br, ai - bi, gm[2 * (u + hn)], -gm[2 * (u + hn) + 1])
        f1[u] = tr * 0.5
        f1[u + qn] = ti * 0.5
    return f0, f1


def merge(f0, f1, logn):
    gm = _table()
    n = 1 << logn
    hn = n >> 1
    qn = hn >> 1
    f = [0.0] * n
    f[0] = f0[0]
    f[hn] = f1[0]
    for u in range(qn):
        ar, ai = f0[u], f0[u + qn]
        br, bi = _mul(f1[u], f1[u + qn], gm[2 * (u + hn)], gm[2 * (u + hn) + 1])
        f[2 * u] = ar + br
        f[2 * u + hn] = ai + bi
        f[2 * u + 1] = ar - br
        f[2 * u + 1 + hn] = ai - bi
    return f


def _ldl(g00, g01, g11, logn):
    hn = 1 << (logn - 1)
    l10 = [0.0] * (2 * hn)
    d11 = [0.0] * (2 * hn)
    for u in range(hn):
        ar, ai = g00[u], g00[u + hn]
        m = 1.0 / (ar * ar + ai * ai)
        br, bi = ar * m, -ai * m
        mr, mi = _mul(g01[u], g01[u + hn], br, bi)
        tr, ti = _mul(mr, mi, g01[u], -g01[u + hn])
        d11[u] = g11[u] - tr
        d11[u + hn] = g11[u + hn] - ti
        l10[u] = mr
        l10[u + hn] = -mi
    return l10, d11


def tree_size(logn):
    return (logn + 1) << logn


def build_tree(g00, g01, g11, logn):
    if logn == 0:
        return [g00[0]]
    l10, d11 = _ldl(g00, g01, g11, logn)
    a0, a1 = split(g00, logn)
    b0, b1 = split(d11, logn)
    return l10 + build_tree(a0, a1, a0, logn - 1) + build_tree(b0, b1, b0, logn - 1)


def normalize(tree, logn, inv_sigma):
    out = list(tree)

    def walk(offset, level):
        if level == 0:
            out[offset] = math.sqrt(out[offset]) * inv_sigma if out[offset] >= 0.0 else math.nan
            return
        n = 1 << level
        walk(offset + n, level - 1)
        walk(offset + n + tree_size(level - 1), level - 1)

    walk(0, logn)
    return out


def ffsampling(t0, t1, tree, logn, samp):
    n = 1 << logn
    if logn == 2:
        return _leaf_node(t0, t1, tree, samp)
    hn = n >> 1
    right = tree[n + tree_size(logn - 1):]
    left = tree[n:]
    a, b = split(t1, logn)
    z1a, z1b = ffsampling(a, b, right, logn - 1, samp)
    z1 = merge(z1a, z1b, logn)
    tb = [0.0] * n
    for u in range(hn):
        dr, di = t1[u] - z1[u], t1[u + hn] - z1[u + hn]
        pr, pi = _mul(dr, di, tree[u], tree[u + hn])
        tb[u] = pr + t0[u]
        tb[u + hn] = pi + t0[u + hn]
    c, d = split(tb, logn)
    z0a, z0b = ffsampling(c, d, left, logn - 1, samp)
    z0 = merge(z0a, z0b, logn)
    return z0, z1


def _leaf_node(t0, t1, tree, samp):
    invsqrt2 = _table()[4]
    invsqrt8 = invsqrt2 * 0.5
    tree0 = tree[4:8]
    tree1 = tree[8:12]

    def child(t, sub):
        a_re, a_im, b_re, b_im = t[0], t[2], t[1], t[3]
        w0 = (a_re + b_re) * 0.5
        w1 = (a_im + b_im) * 0.5
        c_re = a_re - b_re
        c_im = a_im - b_im
        w2 = (c_re + c_im) * invsqrt8
        w3 = (c_im - c_re) * invsqrt8

        x0, x1 = w2, w3
        y0, y1 = samp(x0, x1, sub[3])
        w2, w3 = float(y0), float(y1)
        a_re, a_im = x0 - w2, x1 - w3
        c_re, c_im = _mul(a_re, a_im, sub[0], sub[1])
        x0, x1 = c_re + w0, c_im + w1
        y0, y1 = samp(x0, x1, sub[2])
        w0, w1 = float(y0), float(y1)

        c_re = (w2 - w3) * invsqrt2
        c_im = (w2 + w3) * invsqrt2
        return [w0 + c_re, w0 - c_re, w1 + c_im, w1 - c_im]

    z1 = child(t1, tree1)
    tb = [0.0] * 4
    for u in range(2):
        dr, di = t1[u] - z1[u], t1[u + 2] - z1[u + 2]
        pr, pi = _mul(dr, di, tree[u], tree[u + 2])
        tb[u] = pr + t0[u]
        tb[u + 2] = pi + t0[u + 2]
    z0 = child(tb, tree0)
    return z0, z1
