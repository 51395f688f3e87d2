from .consts import Q, ntt_inverse_twiddles, ntt_twiddles


def ntt(coefs, q=Q):
    # cooley-tukey on the bit-reversed table, output in bit-reversed order
    tw = ntt_twiddles()
    a = [c % q for c in coefs]
    n = len(a)
    t = n
    m = 1
    while m < n:
        ht = t >> 1
        for i in range(m):
            j1 = i * t
            s = tw[m + i]
            for j in range(j1, j1 + ht):
                u = a[j]
                v = a[j + ht] * s % q
                a[j] = (u + v) % q
                a[j + ht] = (u - v) % q
        t = ht
        m <<= 1
    return a


def intt(values, q=Q):
    tw = ntt_inverse_twiddles()
    a = list(values)
    n = len(a)
    t = 1
    m = n
    while m > 1:
        hm = m >> 1
        dt = t << 1
        for i in range(hm):
            j1 = i * dt
            s = tw[hm + i]
            for j in range(j1, j1 + t):
                u = a[j]
                v = a[j + t]
                a[j] = (u + v) % q
                a[j + t] = (u - v) * s % q
        t = dt
        m = hm
    ninv = pow(n, -1, q)
    return [x * ninv % q for x in a]


def pointwise_mul(a, b, q=Q):
    return [x * y % q for x, y in zip(a, b)]


def poly_mul_mod(a, b, q=Q):
    return intt(pointwise_mul(ntt(a, q), ntt(b, q), q), q)


def is_invertible(coefs, q=Q):
    return all(v != 0 for v in ntt(coefs, q))


def public_key(f, g, q=Q):
    fn = ntt(f, q)
    gn = ntt(g, q)
    if any(v == 0 for v in fn):
        raise ValueError("f is not invertible mod q")
    return intt([y * pow(x, q - 2, q) % q for x, y in zip(fn, gn)], q)


def hash_to_point(shake_state, q, n):
    # 16-bit big-endian values below k*q are kept and reduced mod q
    limit = (65536 // q) * q
    size = 4 * n
    while True:
        stream = shake_state.copy().digest(size)
        coefs = []
        for k in range(0, size, 2):
            value = (stream[k] << 8) | stream[k + 1]
            if value < limit:
                coefs.append(value % q)
                if len(coefs) == n:
                    return coefs
        size *= 2


def center(value, q=Q):
    value %= q
    return value - q if value > q // 2 else value


def squared_norm(coefs):
    return sum(c * c for c in coefs)


def verify(h, c, s2, bound, q=Q):
    # s1 = c - s2 h centered mod q, accepted when |s1|^2 + |s2|^2 <= bound
    product = poly_mul_mod([x % q for x in s2], h, q)
    s1 = [center(a - b, q) for a, b in zip(c, product)]
    norm = squared_norm(s1) + squared_norm(s2)
    return norm <= bound, s1, norm
