import random

import gen_cases
from rfmodel import engine, keygen, ntru, ntt
from rfmodel.consts import Q

OP_LOAD_KEY = 0x01
OP_SIGN = 0x02
OP_SIGN_DET = 0x03
OP_VERIFY = 0x04
OP_ZEROIZE = 0x05
OP_KEYGEN = 0x06

CANDIDATE_BASE = 0x0000_0002_0000_0000
REGIONS = [(slot, half) for slot in (0, 1) for half in (0, 1)]
VERSIONS = (1, 2, 3)
TRNG_WORDS = engine.TRNG_BYTES // 8

ABORT_AFTER_POST = 0
ABORT_AFTER_FETCH = 1
ABORT_AFTER_READ = 2
ABORT_AFTER_WRITE = 3

# seed -> jobs and the logn of the one larger key (0 for none); seeds 1 to 3 run in make test, the others in
# make test-full, where the larger key takes every logn from 4 to 9
QUICK_SEEDS = {
    1: (200, 4),
    2: (200, 4),
    3: (200, 0),
    24: (200, 0),
}
FULL_SEEDS = {seed: (120, 4 + (seed - 4) % 6) for seed in range(4, 24)}
SEEDS = {**QUICK_SEEDS, **FULL_SEEDS}

# a VERIFY of the full seeds takes its public key from a set of every logn 2 to MAX_LOGN this often
WIDE_VERIFY = 0.3

# in these seeds a KEYGEN from a memory seed replaces the drawn job this often, and its key is version 3 of its
# region; the choice has a generator of its own, so the other jobs draw as they do in the seeds without KEYGEN
KEYGEN_SEEDS = {24} | {seed for seed in FULL_SEEDS if seed % 2 == 0}
KEYGEN_SHARE = 0.03
KEYGEN_VERSION = 3


def padded(length):
    return (length + 15) // 16 * 16


class KeyPool:
    def __init__(self, seed, big):
        self.rng = random.Random("random-keys-%d" % seed)
        self.keys = {}
        self.signers = {}
        for region in REGIONS:
            for version in (1, 2):
                logn = self.rng.choice((2, 3))
                if big and region == (1, 0) and version == 2:
                    logn = big
                key = ntru.keygen(logn, seed="random-%d-%d-%d-%d" % (seed, region[0], region[1], version))
                signer = engine.Engine()
                done, _ = signer.load_key(0, 0, logn, *key)
                assert done.status == engine.OK
                self.keys[(region, version)] = (logn, key)
                self.signers[(region, version)] = signer
        # version 3 of each region is the key a KEYGEN of its seed generates
        self.seeds = {}
        for region in REGIONS:
            logn = self.rng.choice((2, 3))
            for _ in range(100):
                seed = bytes(self.rng.getrandbits(8) for _ in range(keygen.SEED_BYTES))
                result = keygen.generate(logn, seed)
                if result.rejected <= 6:
                    break
            signer = engine.Engine()
            assert signer.load_key(0, 0, logn, *result.key)[0].status == engine.OK
            self.keys[(region, KEYGEN_VERSION)] = (logn, result.key)
            self.signers[(region, KEYGEN_VERSION)] = signer
            self.seeds[region] = (seed, result.rejected)

    def logn(self, region, version):
        return self.keys[(region, version)][0]

    def widest(self, region):
        return max(self.logn(region, version) for version in VERSIONS)

    def public_key(self, region, version):
        f, g, _, _ = self.keys[(region, version)][1]
        return ntt.public_key(f, g)


class Traffic:
    def __init__(self, case, seed):
        self.case = case
        self.jobs, big = SEEDS[seed]
        self.rng = random.Random("random-traffic-%d" % seed)
        self.pool = KeyPool(seed, big)
        self.wide = {}
        if seed in FULL_SEEDS:
            for logn in range(2, gen_cases.CFG["max_logn"] + 1):
                f, g, F, G = ntru.keygen(logn, seed="random-wide-%d-%d" % (seed, logn))
                signer = engine.Engine()
                assert signer.load_key(0, 0, logn, f, g, F, G)[0].status == engine.OK
                self.wide[logn] = (ntt.public_key(f, g), signer)
        self.next_candidate = CANDIDATE_BASE
        self.choice = random.Random("random-keygen-%d" % seed)
        self.keygen_share = KEYGEN_SHARE if seed in KEYGEN_SEEDS else 0.0
        self.block = [self.rng.getrandbits(64) for _ in range(TRNG_WORDS)]
        self.signs = 0

    def rotation(self, r):
        words = [self.block[(r + k) % TRNG_WORDS] for k in range(TRNG_WORDS)]
        return b"".join(word.to_bytes(8, "little") for word in words)

    def store(self, image):
        addr = self.next_candidate
        self.case.preload(addr, image)
        self.next_candidate += padded(len(image)) + 64
        return addr

    def message(self):
        choice = self.rng.random()
        if choice < 0.1:
            length = self.rng.choice((0, 1, 135, 136, 137))
        elif choice < 0.8:
            length = self.rng.randrange(1, 96)
        else:
            length = self.rng.randrange(96, 400)
        cross = self.rng.random() < 0.05 and length > 40
        return self.case.message(length, self.rng.randrange(16), cross)

    # P n<id> holds the count, P c<id>_<k> candidate k (status 7:0, restarts 23:8, key version 31:24, TRNG
    # rotation 39:32, logn 47:40) and P a<id>_<k> where its padded image lies in the candidate area
    def candidates(self, ident, region, found):
        self.case.param("n%x" % ident, len(found))
        for k, (done, version, rotation, sig) in enumerate(found):
            logn = self.pool.logn(region, version)
            word = done.status | done.restarts << 8 | version << 24 | rotation << 32 | logn << 40
            self.case.param("c%x_%x" % (ident, k), word)
            if done.status == engine.OK:
                self.case.param("a%x_%x" % (ident, k), self.store(sig + bytes(padded(len(sig)) - len(sig))))

    def sign(self, queue, region, opcode):
        msg, msg_addr = self.message()
        sig_addr, sig_len = self.case.sig_buffer(self.pool.widest(region))
        found = []
        for version in VERSIONS:
            signer = self.pool.signers[(region, version)]
            if opcode == OP_SIGN_DET:
                done, sig = signer.sign_det(0, 0, msg)
                found.append((done, version, 0, sig))
            else:
                for r in range(TRNG_WORDS):
                    done, sig = signer.sign_trng(0, 0, msg, self.rotation(r))
                    found.append((done, version, r, sig))
        if opcode == OP_SIGN:
            self.signs += 1
        ident = self.case.job(queue, opcode, found[0][0].status, slot=region[0], half=region[1],
                              msg_addr=msg_addr, msg_len=len(msg), sig_addr=sig_addr, sig_len=sig_len,
                              reads=[(msg_addr, len(msg))], writes=[(sig_addr, sig_len)],
                              key_logn=self.pool.logn(region, 1))
        self.candidates(ident, region, found)
        return ident

    # P v<id> is the key version the LOAD_KEY puts in its region, 0 for a key that fails its checks
    def load_key(self, queue, region):
        version = self.rng.choice((1, 1, 1, 2, 2, 2, 2, 0))
        if version:
            logn, key = self.pool.keys[(region, version)]
        else:
            logn, (f, g, F, G) = self.pool.keys[(region, 1)]
            if self.rng.random() < 0.5:
                key = (f, g, [F[0] + 1] + F[1:], G)
            else:
                key = (f, g, G, F)
            check = engine.Engine()
            assert check.load_key(0, 0, logn, *key)[0].status == engine.INVALID
        image = engine.key_image(*key)
        addr = self.case.buffer(image)
        status = engine.OK if version else engine.INVALID
        ident = self.case.job(queue, OP_LOAD_KEY, status, logn=logn, slot=region[0], half=region[1],
                              key_addr=addr, reads=[(addr, len(image))])
        self.case.param("v%x" % ident, version)
        return ident

    # P v<id> as for a LOAD_KEY, and the public key and image it writes as E records
    def keygen(self, queue, region):
        logn, (f, g, F, G) = self.pool.keys[(region, KEYGEN_VERSION)]
        seed, rejected = self.pool.seeds[region]
        n = 1 << logn
        seed_addr = self.case.buffer(seed, self.choice.randrange(16))
        h = engine.encode_coefs(ntt.public_key(f, g), signed=False)
        pk_len = padded(2 * n)
        key_addr = self.case.buffer(bytes(self.choice.getrandbits(8) for _ in range(pk_len)))
        export_addr = self.case.buffer(bytes(self.choice.getrandbits(8) for _ in range(8 * n)))
        ident = self.case.job(queue, OP_KEYGEN, engine.OK, logn=logn, slot=region[0], half=region[1],
                              msg_addr=seed_addr, key_addr=key_addr, restarts=rejected,
                              reads=[(seed_addr, keygen.SEED_BYTES)], writes=[(key_addr, pk_len), (export_addr, 8 * n)],
                              desc_flags=gen_cases.KEYGEN_MEMORY_SEED | gen_cases.KEYGEN_EXPORT,
                              export_addr=export_addr,
                              expect=[(key_addr, h + bytes(pk_len - len(h))),
                                      (export_addr, engine.key_image(f, g, F, G))])
        self.case.param("v%x" % ident, KEYGEN_VERSION)
        return ident

    def verify(self, queue):
        if self.wide and self.rng.random() < WIDE_VERIFY:
            logn = self.rng.choice(sorted(self.wide))
            h, signer = self.wide[logn]
            h = list(h)
        else:
            region = self.rng.choice(REGIONS)
            version = self.rng.choice((1, 2))
            logn = self.pool.logn(region, version)
            h = list(self.pool.public_key(region, version))
            signer = self.pool.signers[(region, version)]
        msg, msg_addr = self.message()
        trng = bytes(self.rng.getrandbits(8) for _ in range(engine.TRNG_BYTES))
        done, sig = signer.sign_trng(0, 0, msg, trng)
        assert done.status == engine.OK
        tamper = self.rng.choice(("none", "none", "none", "salt", "s2", "msg", "h", "range"))
        sig = bytearray(sig)
        if tamper == "salt":
            sig[self.rng.randrange(engine.SALT_BYTES)] ^= 1 << self.rng.randrange(8)
        elif tamper == "s2":
            k = engine.SALT_BYTES + 2 * self.rng.randrange(1 << logn)
            sig[k] ^= 1 << self.rng.randrange(4)
        elif tamper == "msg" and len(msg):
            k = self.rng.randrange(len(msg))
            msg = msg[:k] + bytes([msg[k] ^ 0x40]) + msg[k + 1:]
            self.case.preload(msg_addr + k, msg[k:k + 1])
        elif tamper == "h":
            h[self.rng.randrange(len(h))] = Q + self.rng.randrange(4)
        elif tamper == "range":
            s2 = engine.decode_coefs(sig[engine.SALT_BYTES:])
            s2[self.rng.randrange(len(s2))] = (Q + 1) // 2
            sig = bytearray(sig[:engine.SALT_BYTES] + engine.encode_coefs(s2))
        sig = bytes(sig)
        status = engine.Engine().verify(logn, h, msg, sig)[0].status
        pk_addr = self.case.buffer(engine.encode_coefs(h, signed=False))
        sig_addr = self.case.buffer(sig)
        return self.case.job(queue, OP_VERIFY, status, logn=logn, msg_addr=msg_addr, msg_len=len(msg),
                             key_addr=pk_addr, sig_addr=sig_addr, sig_len=len(sig),
                             reads=[(msg_addr, len(msg)), (pk_addr, 2 << logn), (sig_addr, len(sig))])

    def invalid(self, queue):
        # each of these completes INVALID whatever the regions hold
        kind = self.rng.randrange(6)
        msg, msg_addr = self.message()
        sig_addr, _ = self.case.sig_buffer(3)
        if kind == 0:
            return self.case.raw(queue, self.rng.choice((0x00, 0x07, 0x80, 0xFF)), logn=3, msg_addr=msg_addr,
                                 msg_len=len(msg), sig_addr=sig_addr)
        if kind == 1:
            return self.case.raw(queue, self.rng.choice((OP_SIGN, OP_SIGN_DET)), slot=2, msg_addr=msg_addr,
                                 msg_len=len(msg), sig_addr=sig_addr)
        if kind == 2:
            return self.case.raw(queue, OP_SIGN_DET, slot=self.rng.randrange(2), half=self.rng.randrange(2),
                                 msg_addr=msg_addr, msg_len=len(msg), sig_addr=sig_addr + 8)
        if kind == 3:
            return self.case.raw(queue, OP_LOAD_KEY, logn=self.rng.choice((0, 1, 11)), key_addr=sig_addr)
        if kind == 4:
            return self.case.raw(queue, OP_VERIFY, logn=1, key_addr=sig_addr, sig_addr=sig_addr,
                                 msg_addr=msg_addr, msg_len=len(msg))
        return self.case.raw(queue, OP_ZEROIZE, slot=self.rng.randrange(2), half=2)

    # stimulus keyed by the job posted next: gap, group, abort (mode 7:0, delay above) and the episodes
    def schedule(self, ident):
        rng = self.rng
        param = self.case.param
        if rng.random() < 0.7:
            param("gap%x" % ident, rng.randrange(0, 300))
        else:
            param("gap%x" % ident, rng.choice((1000, 3000, 8000)))
        if rng.random() < 0.3:
            param("group%x" % ident, 1)
        if rng.random() < 0.16:
            mode = rng.choice((ABORT_AFTER_POST, ABORT_AFTER_FETCH, ABORT_AFTER_READ, ABORT_AFTER_WRITE))
            delay = rng.choice((0, rng.randrange(40), rng.randrange(2000)))
            param("abort%x" % ident, mode | delay << 8)
        if rng.random() < 0.06:
            pct = rng.choice((25, 50, 80, 100))
            low = rng.choice((0, 0, 5, 20))
            param("traffic%x" % ident, pct | low << 8 | (low + rng.choice((0, 10, 60))) << 16 |
                  rng.randrange(2) << 24)
        if rng.random() < 0.05:
            param("weights%x" % ident, rng.getrandbits(32) & 0x03030303)
        if rng.random() < 0.05:
            param("mode%x" % ident, rng.randrange(2))
        if rng.random() < 0.08:
            param("stall%x" % ident, rng.choice((0, 30, 70, 95, 100)))
        if rng.random() < 0.03:
            param("pause%x" % ident, rng.randrange(4) | rng.choice((300, 2000)) << 8)
        if rng.random() < 0.02:
            param("hold%x" % ident, rng.choice((200, 1500)))
        if rng.random() < 0.03:
            param("drop%x" % ident, 1)

    def build(self):
        for region in REGIONS:
            ident = self.load_key(self.rng.randrange(4), region)
            self.schedule(ident)
        kinds = ("sign_det",) * 28 + ("sign",) * 10 + ("verify",) * 20 + ("load_key",) * 14 + \
            ("zeroize",) * 4 + ("invalid",) * 4
        while self.case.jobs < self.jobs:
            queue = self.rng.choice((0, 0, 1, 1, 2, 3))
            kind = self.rng.choice(kinds)
            region = self.rng.choice(REGIONS)
            if self.choice.random() < self.keygen_share:
                ident = self.keygen(queue, region)
            elif kind == "sign_det":
                ident = self.sign(queue, region, OP_SIGN_DET)
            elif kind == "sign":
                ident = self.sign(queue, region, OP_SIGN)
            elif kind == "verify":
                ident = self.verify(queue)
            elif kind == "load_key":
                ident = self.load_key(queue, region)
            elif kind == "zeroize":
                ident = self.case.job(queue, OP_ZEROIZE, engine.OK, slot=region[0], half=region[1])
            else:
                ident = self.invalid(queue)
            self.schedule(ident)
        # the stream repeats one block, so a SIGN sees one of 13 rotations of it
        for _ in range(self.signs + 2):
            for word in self.block:
                self.case.lines.append("T %016x" % word)


def builder(seed):
    def build(case):
        Traffic(case, seed).build()
    return build


TESTS = {"random_s%d" % seed: builder(seed) for seed in SEEDS}
FULL_TESTS = {"random_s%d" % seed for seed in FULL_SEEDS}
