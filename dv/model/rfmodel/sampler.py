import hashlib

from .fpmath import TWO63, floor, half, i2f, mul, sub, trunc

RECORD_BYTES = 18
MAX_ROUNDS = 64
MASK64 = (1 << 64) - 1


def base_sample(base, cdt):
    return sum(1 for entry in cdt if base < entry)


def _fixed63(x):
    # trunc to a signed integer, wrapped into 64 bits, then shifted left once
    return (trunc(mul(x, TWO63)) << 1) & MASK64


def ber_exp(x, ccs, consts, accept):
    si = trunc(mul(x, consts.inv_ln2))
    rr = sub(x, mul(i2f(si), consts.ln2))
    si = min(si, 63)

    coefs = consts.exp_coefs
    zz = _fixed63(rr)
    y = coefs[0]
    for coef in coefs[1:]:
        y = (coef - ((zz * y) >> 64)) & MASK64

    zz = _fixed63(ccs)
    y = (zz * y) >> 64
    w = (((y << 1) - 1) & MASK64) >> si
    return accept < w


def split_record(record):
    base = int.from_bytes(record[0:9], "little")
    sign = record[9] & 1
    accept = int.from_bytes(record[10:18], "little")
    return base, sign, accept


def call_setup(mu, isigma, consts):
    s = floor(mu)
    r = sub(mu, i2f(s))
    dss = half(mul(isigma, isigma))
    ccs = mul(isigma, consts.sigma_min)
    return s, r, dss, ccs


def trial(mu, isigma, record, consts, setup=None):
    s, r, dss, ccs = setup if setup is not None else call_setup(mu, isigma, consts)
    base, sign, accept = split_record(record)
    z0 = base_sample(base, consts.cdt)
    z = sign + (2 * sign - 1) * z0
    d = sub(i2f(z), r)
    x = sub(mul(mul(d, d), dss), mul(i2f(z0 * z0), consts.inv_2sigma2_max))
    if ber_exp(x, ccs, consts, accept):
        return s + z
    return None


class Tape:
    # position counts consumed records; records squeezed ahead stay unused
    def __init__(self, seed):
        self.seed = bytes(seed)
        self.position = 0
        self._stream = b""

    def _fill(self, end_record):
        need = end_record * RECORD_BYTES
        if need > len(self._stream):
            size = max(need, 2 * len(self._stream), 64 * RECORD_BYTES)
            self._stream = hashlib.shake_256(self.seed).digest(size)

    def peek(self, index):
        # record position + index, not consumed
        k = self.position + index
        self._fill(k + 1)
        return self._stream[k * RECORD_BYTES:(k + 1) * RECORD_BYTES]

    def consume(self, count):
        self.position += count

    def next(self):
        record = self.peek(0)
        self.consume(1)
        return record


def pair(center0, center1, isigma, tape, consts, trace=None):
    centers = (center0, center1)
    setups = [call_setup(c, isigma, consts) for c in centers]
    results = [None, None]
    used = [0, 0]
    rounds = 0
    while rounds < MAX_ROUNDS and None in results:
        for lane in range(2):
            if results[lane] is None:
                record = tape.peek(2 * rounds + lane)
                used[lane] += 1
                results[lane] = trial(centers[lane], isigma, record, consts, setups[lane])
        rounds += 1
    tape.consume(2 * rounds)
    limit = None in results
    if trace is not None:
        for lane in range(2):
            trace.append((centers[lane], isigma, results[lane], used[lane]))
    return results[0], results[1], rounds, limit

