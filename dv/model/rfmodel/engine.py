import hashlib
import math
from dataclasses import dataclass

from . import fpmath as fm
from . import ntt
from .consts import MIN_LOGN, Q, params
from .sampler import Tape, pair

OK = 0
VERIFY_FAIL = 1
DMA_ERROR = 2
ABORTED = 3
INVALID = 4
LIMIT = 5

STATUS_NAMES = {
    OK: "OK",
    VERIFY_FAIL: "VERIFY_FAIL",
    DMA_ERROR: "DMA_ERROR",
    ABORTED: "ABORTED",
    INVALID: "INVALID",
    LIMIT: "LIMIT",
}

SALT_BYTES = 40
SEED_BYTES = 64
TRNG_BYTES = SALT_BYTES + SEED_BYTES

DEFAULT_CFG = {"sampler_lanes": 2, "fp_pipes": 2, "key_slots": 2, "max_logn": 10}


@dataclass
class Completion:
    status: int
    restarts: int = 0

    @property
    def name(self):
        return STATUS_NAMES[self.status]


class PairLimit(Exception):
    pass


# memory images

def encode_coefs(coefs, signed=True):
    out = bytearray()
    for c in coefs:
        out += int(c).to_bytes(2, "little", signed=signed)
    return bytes(out)


def decode_coefs(data, signed=True):
    return [int.from_bytes(data[k:k + 2], "little", signed=signed) for k in range(0, len(data), 2)]


def key_image(f, g, F, G):
    return b"".join(encode_coefs(p) for p in (f, g, F, G))


def signature_image(salt, s2):
    return bytes(salt) + encode_coefs(s2)


def det_salt(logn):
    return (bytes([0, logn]) + b"FALCON_DET").ljust(SALT_BYTES, b"\0")


def split_trng(stream):
    # a sign takes the salt first, then the tape seed
    return bytes(stream[:SALT_BYTES]), bytes(stream[SALT_BYTES:TRNG_BYTES])


def target(salt, msg, logn):
    state = hashlib.shake_256(bytes(salt) + bytes(msg))
    return ntt.hash_to_point(state, Q, 1 << logn)


class Key:
    def __init__(self, logn, f, g, F, G):
        self.logn = logn
        self.image = key_image(f, g, F, G)
        self.b00 = fm.fft(fm.from_coefs(g), logn)
        self.b01 = fm.poly_neg(fm.fft(fm.from_coefs(f), logn))
        self.b10 = fm.fft(fm.from_coefs(G), logn)
        self.b11 = fm.poly_neg(fm.fft(fm.from_coefs(F), logn))
        g00, g01, g11 = fm.gram(self.b00, self.b01, self.b10, self.b11)
        self.tree = fm.normalize_tree(fm.ldl_tree(g00, g01, g11, logn), logn, params(logn).inv_sigma)
        self.f_ntt = ntt.ntt(f)
        self.g_ntt = ntt.ntt(g)
        self.F_ntt = ntt.ntt(F)
        self.G_ntt = ntt.ntt(G)
        self.h = None
        self.h_ntt = None
        self.prefix = hashlib.shake_256(bytes([logn]) + self.image)

    def check(self):
        # f invertible, f G - g F = 0 mod q, every leaf inside [sigma_min, sigma_max]
        p = params(self.logn)
        if any(v == 0 for v in self.f_ntt):
            return False
        for a, b, c, d in zip(self.f_ntt, self.G_ntt, self.g_ntt, self.F_ntt):
            if (a * b - c * d) % Q != 0:
                return False
        for leaf in fm.tree_leaves(self.tree, self.logn):
            if not math.isfinite(leaf) or not leaf > 0.0:
                return False
            if fm.mul(leaf, p.sigma_min) > 1.0 or fm.mul(leaf, p.sigma_max) < 1.0:
                return False
        self.h_ntt = [g * pow(f, Q - 2, Q) % Q for f, g in zip(self.f_ntt, self.g_ntt)]
        self.h = ntt.intt(self.h_ntt)
        return True


class Engine:
    def __init__(self, cfg=None, restart_limit=0xFFFF, trace=False):
        self.cfg = dict(DEFAULT_CFG)
        if cfg:
            self.cfg.update(cfg)
        self.restart_limit = restart_limit
        self.trace = trace
        self.regions = {}
        self.last_trace = []
        self.last_records = 0
        self.last_keygen = None

    # region bookkeeping

    def _slot_ok(self, slot, half):
        return 0 <= slot < self.cfg["key_slots"] and half in (0, 1)

    def _named_key(self, slot, half):
        key = self.regions.get((slot, half))
        if key is None:
            return None
        if half == 1 and key.logn == self.cfg["max_logn"]:
            return None
        return key

    def _wipe(self, slot, half):
        key = self.regions.get((slot, half))
        if key is not None and key.logn == self.cfg["max_logn"]:
            self.regions.pop((slot, 0), None)
            self.regions.pop((slot, 1), None)
        else:
            self.regions.pop((slot, half), None)

    def wipe_named(self, slot, half, logn):
        # the regions a LOAD_KEY or KEYGEN of this logn overwrites
        if logn == self.cfg["max_logn"]:
            self._wipe(slot, 0)
            self._wipe(slot, 1)
        else:
            self._wipe(slot, half)

    def region_valid(self, slot, half):
        return self._named_key(slot, half) is not None

    # jobs

    def load_key(self, slot, half, logn, f, g, F, G):
        max_logn = self.cfg["max_logn"]
        if not MIN_LOGN <= logn <= max_logn or not self._slot_ok(slot, half):
            return Completion(INVALID), b""
        if logn == max_logn and half == 1:
            return Completion(INVALID), b""
        n = 1 << logn
        if any(len(p) != n for p in (f, g, F, G)):
            raise ValueError("key polynomials must have %d coefficients" % n)

        if logn == max_logn:
            self._wipe(slot, 0)
            self._wipe(slot, 1)
        else:
            self._wipe(slot, half)

        key = Key(logn, f, g, F, G)
        if not key.check():
            return Completion(INVALID), b""
        if logn == max_logn:
            self.regions[(slot, 0)] = key
            self.regions[(slot, 1)] = key
        else:
            self.regions[(slot, half)] = key
        return Completion(OK), b""

    def keygen(self, slot, half, logn, seed, export=False, limit=1024):
        from . import keygen
        max_logn = self.cfg["max_logn"]
        if not MIN_LOGN <= logn <= max_logn or not self._slot_ok(slot, half):
            return Completion(INVALID), b""
        if logn == max_logn and half == 1:
            return Completion(INVALID), b""

        self.wipe_named(slot, half, logn)

        result = keygen.generate(logn, seed, limit)
        self.last_keygen = result
        if result.key is None:
            return Completion(LIMIT, result.rejected), b""
        key = Key(logn, *result.key)
        if not key.check():
            return Completion(INVALID, result.rejected), b""
        if logn == max_logn:
            self.regions[(slot, 0)] = key
            self.regions[(slot, 1)] = key
        else:
            self.regions[(slot, half)] = key
        out = encode_coefs(key.h, signed=False)
        if export:
            out += key.image
        return Completion(OK, result.rejected), out

    def zeroize(self, slot, half):
        if not self._slot_ok(slot, half):
            return Completion(INVALID), b""
        key = self.regions.get((slot, half))
        if key is not None and half == 1 and key.logn == self.cfg["max_logn"]:
            return Completion(INVALID), b""
        self._wipe(slot, half)
        return Completion(OK), b""

    def sign(self, slot, half, msg, salt, tape_seed):
        if not self._slot_ok(slot, half):
            return Completion(INVALID), b""
        key = self._named_key(slot, half)
        if key is None:
            return Completion(INVALID), b""
        return self._sign(key, msg, salt, Tape(tape_seed))

    def sign_trng(self, slot, half, msg, trng_stream):
        salt, seed = split_trng(trng_stream)
        return self.sign(slot, half, msg, salt, seed)

    def sign_det(self, slot, half, msg):
        if not self._slot_ok(slot, half):
            return Completion(INVALID), b""
        key = self._named_key(slot, half)
        if key is None:
            return Completion(INVALID), b""
        state = key.prefix.copy()
        state.update(bytes(msg))
        seed = state.digest(SEED_BYTES)
        return self._sign(key, msg, det_salt(key.logn), Tape(seed))

    def verify(self, logn, h, msg, sig):
        if not MIN_LOGN <= logn <= self.cfg["max_logn"]:
            return Completion(INVALID), b""
        n = 1 << logn
        if len(h) != n or len(sig) != SALT_BYTES + 2 * n:
            raise ValueError("public key or signature of the wrong size")
        s2 = decode_coefs(sig[SALT_BYTES:])
        if any(not 0 <= x < Q for x in h):
            return Completion(VERIFY_FAIL), b""
        if any(abs(x) > (Q - 1) // 2 for x in s2):
            return Completion(VERIFY_FAIL), b""
        c = target(sig[:SALT_BYTES], msg, logn)
        ok, _, _ = ntt.verify(list(h), c, s2, params(logn).bound)
        return Completion(OK if ok else VERIFY_FAIL), b""

    # signing core

    def _sign(self, key, msg, salt, tape):
        logn = key.logn
        p = params(logn)
        self.last_trace = []
        c = target(salt, msg, logn)

        C = fm.fft(fm.from_coefs(c), logn)
        t0 = fm.poly_scale(fm.poly_cmul(C, key.b11), p.inv_q)
        t1 = fm.poly_scale(fm.poly_cmul(C, key.b01), fm.neg(p.inv_q))

        def pair_fn(center0, center1, isigma):
            trace = self.last_trace if self.trace else None
            z0, z1, _, limit = pair(center0, center1, isigma, tape, p, trace)
            if limit:
                raise PairLimit()
            return z0, z1

        restarts = 0
        while True:
            try:
                z0, z1 = fm.ffsampling(t0, t1, key.tree, logn, pair_fn)
            except PairLimit:
                self.last_records = tape.position
                return Completion(LIMIT, restarts), b""
            s1, s2 = lattice_point(t0, t1, z0, z1, key, logn)
            norm = sum(x * x for x in s1) + sum(x * x for x in s2)
            if norm <= p.bound:
                break
            restarts += 1
            if restarts >= max(self.restart_limit, 1):
                self.last_records = tape.position
                return Completion(LIMIT, restarts), b""
        self.last_records = tape.position

        # verify-after-sign on the key's own h
        ok, _, _ = ntt.verify(key.h, c, s2, p.bound)
        if not ok or any(abs(x) > (Q - 1) // 2 for x in s2):
            return Completion(VERIFY_FAIL, restarts), b""
        return Completion(OK, restarts), signature_image(salt, s2)


def lattice_point(t0, t1, z0, z1, key, logn):
    d0 = fm.poly_sub(t0, z0)
    d1 = fm.poly_sub(t1, z1)
    v0 = fm.poly_add(fm.poly_cmul(d0, key.b00), fm.poly_cmul(d1, key.b10))
    v1 = fm.poly_add(fm.poly_cmul(d0, key.b01), fm.poly_cmul(d1, key.b11))
    s1 = [fm.rint(x) for x in fm.to_coefs(fm.ifft(v0, logn))]
    s2 = [fm.rint(x) for x in fm.to_coefs(fm.ifft(v1, logn))]
    return s1, s2
