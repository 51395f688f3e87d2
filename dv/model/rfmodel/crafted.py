from . import fpmath as fm
from . import ntt
from .consts import Q, params
from .engine import (LIMIT, OK, SEED_BYTES, VERIFY_FAIL, Completion, PairLimit, det_salt, lattice_point,
                     signature_image, target)
from .sampler import Tape, pair


def target_of(key, c):
    # t0 and t1 in the operation order of the engine's target passes
    p = params(key.logn)
    spectrum = fm.fft(fm.from_coefs(c), key.logn)
    t0 = fm.poly_scale(fm.poly_cmul(spectrum, key.b11), p.inv_q)
    t1 = fm.poly_scale(fm.poly_cmul(spectrum, key.b01), fm.neg(p.inv_q))
    return t0, t1


def det_seed(key, msg):
    state = key.prefix.copy()
    state.update(bytes(msg))
    return state.digest(SEED_BYTES)


def det_target(key, msg):
    return target_of(key, target(det_salt(key.logn), msg, key.logn))


def sample(t0, t1, key, tape, pairs=None):
    # ffSampling with every pair appended to pairs as (center0, center1, leaf, z0, z1, rounds)
    p = params(key.logn)

    def pair_fn(center0, center1, leaf):
        z0, z1, rounds, limit = pair(center0, center1, leaf, tape, p)
        if pairs is not None:
            pairs.append((center0, center1, leaf, z0, z1, rounds))
        if limit:
            raise PairLimit()
        return z0, z1

    return fm.ffsampling(t0, t1, key.tree, key.logn, pair_fn)


def sign_det_with_target(key, msg, t0, t1, restart_limit=0xFFFF):
    """SIGN_DET of msg with (t0, t1) standing in for the target in the work memory.

    The salt, the tape seed and the c of verify-after-sign still come from the
    message. Returns the completion, the signature and the pairs of every attempt.
    """
    logn = key.logn
    p = params(logn)
    c = target(det_salt(logn), msg, logn)
    tape = Tape(det_seed(key, msg))
    pairs = []
    restarts = 0
    while True:
        try:
            z0, z1 = sample(t0, t1, key, tape, pairs)
        except PairLimit:
            return Completion(LIMIT, restarts), b"", pairs
        s1, s2 = lattice_point(t0, t1, z0, z1, key, logn)
        if sum(x * x for x in s1) + sum(x * x for x in s2) <= p.bound:
            break
        restarts += 1
        if restarts >= max(restart_limit, 1):
            return Completion(LIMIT, restarts), b"", pairs
    ok, _, _ = ntt.verify(key.h, c, s2, p.bound)
    if not ok or any(abs(x) > (Q - 1) // 2 for x in s2):
        return Completion(VERIFY_FAIL, restarts), b"", pairs
    return Completion(OK, restarts), signature_image(det_salt(logn), s2), pairs

