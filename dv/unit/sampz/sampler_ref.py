"""Plain SamplerZ reference written from doc/falcon_math.rst, used to cross-check rfmodel."""

import math

MASK64 = (1 << 64) - 1
TWO63 = 9223372036854775808.0

# falcon base sampler table, 24-bit limbs from the high end
CDT_LIMBS = [
    (10745844, 3068844, 3741698), (5559083, 1580863, 8248194),
    (2260429, 13669192, 2736639), (708981, 4421575, 10046180),
    (169348, 7122675, 4136815), (30538, 13063405, 7650655),
    (4132, 14505003, 7826148), (417, 16768101, 11363290),
    (31, 8444042, 8086568), (1, 12844466, 265321),
    (0, 1232676, 13644283), (0, 38047, 9111839),
    (0, 870, 6138264), (0, 14, 12545723),
    (0, 0, 3104126), (0, 0, 28824),
    (0, 0, 198), (0, 0, 1),
]
CDT = [(h << 48) | (m << 24) | l for h, m, l in CDT_LIMBS]

EXP_COEFS = [
    0x00000004741183A3, 0x00000036548CFC06, 0x0000024FDCBF140A,
    0x0000171D939DE045, 0x0000D00CF58F6F84, 0x000680681CF796E3,
    0x002D82D8305B0FEA, 0x011111110E066FD0, 0x0555555555070F00,
    0x155555555581FF00, 0x400000000002B400, 0x7FFFFFFFFFFF4800,
    0x8000000000000000,
]

SIGMA_MAX = 1.8205
INV_2SIGMA2_MAX = 1.0 / (2.0 * SIGMA_MAX * SIGMA_MAX)
LN2 = 0.6931471805599453
INV_LN2 = 1.4426950408889634


def record(raw):
    """Split an 18-byte tape record into (B, b, U)."""
    base = int.from_bytes(raw[0:9], "little")
    sign = raw[9] & 1
    accept = int.from_bytes(raw[10:18], "little")
    return base, sign, accept


def fix63(v):
    return (math.trunc(v * TWO63) & MASK64) << 1 & MASK64


def berexp(x, ccs, accept, k):
    si = math.trunc(x * k.inv_ln2)
    rr = x - float(si) * k.ln2
    si = si if 0 <= si <= 63 else 63
    zz = fix63(rr)
    y = k.exp_coefs[0]
    for u in range(1, 13):
        y = (k.exp_coefs[u] - ((zz * y) >> 64)) & MASK64
    y = (fix63(ccs) * y) >> 64
    w = (((y << 1) - 1) & MASK64) >> si
    return accept < w


def trial(mu, isigma, rec, k):
    """One trial; returns (accepted, s + z)."""
    base, sign, accept = rec
    s = math.floor(mu)
    r = mu - float(s)
    dss = (isigma * isigma) * 0.5
    ccs = isigma * k.sigma_min
    z0 = sum(1 for c in k.cdt if base < c)
    z = sign + (2 * sign - 1) * z0
    d = float(z) - r
    x = (d * d) * dss - float(z0 * z0) * k.inv_2sigma2_max
    return berexp(x, ccs, accept, k), s + z


def pair(center0, center1, isigma, records, k):
    """Serve one pair from a list of (B, b, U); returns (z0, z1, rounds, limit, consumed)."""
    result = [None, None]
    for rnd in range(64):
        for call, mu in enumerate((center0, center1)):
            ok, value = trial(mu, isigma, records[2 * rnd + call], k)
            if ok and result[call] is None:
                result[call] = value
        if result[0] is not None and result[1] is not None:
            return result[0], result[1], rnd + 1, False, 2 * (rnd + 1)
    return result[0] or 0, result[1] or 0, 64, True, 128
