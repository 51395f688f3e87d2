#!/usr/bin/env python3
"""Write the expected values of the rf_falcon top-level tests from rfmodel.

One text file per test is written into --out, plus const.txt with the constant
store image. Every line is a record, fields separated by spaces, numbers in hex
unless noted:

  M addr bytes         memory preload, bytes as one hex string, byte 0 first
  J id queue opcode logn slot half tag msg_addr msg_len key_addr sig_addr
    sig_len status alt restarts flags key_logn desc_flags export_addr
                       one descriptor and its expected completion (alt is a
                       second accepted status or ff, flags bit 0 marks the
                       signature buffer as free to hold undefined data,
                       bit 1 expects a zero tag in the completion,
                       key_logn is the logn a job works at, for the cycle
                       summary only; desc_flags and export_addr fill the
                       descriptor's flags byte and export_addr of a KEYGEN,
                       and the other opcodes carry a pattern there)
  O id bytes           expected signature buffer contents of job id when it
                       completes OK, padded to 16 bytes
  E id addr bytes      expected bytes at addr when job id completes OK (the
                       public key and key source image of a KEYGEN)
  K id addr bytes      bytes that addr must still hold when the entry of job
                       id is read, whatever its status
  A id restarts bytes  a second accepted outcome of job id, OK with this
                       restart count and these buffer contents
  S id name            job id is a SIGN_DET whose signature bytes the
                       testbench writes to <test>.sig under this name, for
                       the comparison across builds
  R id addr len        byte range job id may read (whole 16-byte blocks)
  W id addr len        byte range job id may write
  T word               64-bit TRNG word, in stream order
  P name value         test parameter (value in hex), always with
                       P build, the BUILD register value of the build the
                       file is written for

Everything is reproducible from the test name, --seed and --build.
"""

import argparse
import hashlib
import importlib
import os
import random
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
# the group files import this module by name, and must see the build chosen here
sys.modules.setdefault("gen_cases", sys.modules[__name__])
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from rfmodel import consts, engine, ntru, ntt  # noqa: E402
from rfmodel import keygen as keygen_model  # noqa: E402

OP_NONE = 0x00
OP_LOAD_KEY = 0x01
OP_SIGN = 0x02
OP_SIGN_DET = 0x03
OP_VERIFY = 0x04
OP_ZEROIZE = 0x05
OP_KEYGEN = 0x06

OK = engine.OK
VERIFY_FAIL = engine.VERIFY_FAIL
DMA_ERROR = engine.DMA_ERROR
ABORTED = engine.ABORTED
INVALID = engine.INVALID
LIMIT = engine.LIMIT
NO_ALT = 0xFF

FLAG_UNDEFINED = 1
FLAG_ZERO_TAG = 2

DATA_BASE = 0x0000_0001_8000_0000
TRNG_WORDS = engine.TRNG_BYTES // 8
KEYGEN_TRNG_WORDS = keygen_model.SEED_BYTES // 8
KEYGEN_MEMORY_SEED = 1
KEYGEN_EXPORT = 2
KEYGEN_LIMIT_RESET = 0x400
CFG = dict(engine.DEFAULT_CFG)
BUILD_FIELDS = ("sampler_lanes", "fp_pipes", "key_slots", "max_logn")


def build_value(cfg):
    return cfg["max_logn"] << 24 | cfg["key_slots"] << 16 | cfg["fp_pipes"] << 8 | cfg["sampler_lanes"]


def plain_check(h, msg, sig, logn):
    # signature check written from the interface and math documents, apart from rfmodel
    q = consts.Q
    n = 1 << logn
    stream = hashlib.shake_256(bytes(sig[:engine.SALT_BYTES]) + bytes(msg)).digest(64 * n)
    c = []
    for k in range(0, len(stream), 2):
        value = stream[k] << 8 | stream[k + 1]
        if value < (65536 // q) * q:
            c.append(value % q)
        if len(c) == n:
            break
    s2 = [int.from_bytes(sig[engine.SALT_BYTES + 2 * i:engine.SALT_BYTES + 2 * i + 2], "little", signed=True)
          for i in range(n)]
    product = [0] * n
    for i in range(n):
        for j in range(n):
            if i + j < n:
                product[i + j] += s2[i] * h[j]
            else:
                product[i + j - n] -= s2[i] * h[j]
    s1 = [(a - b) % q for a, b in zip(c, product)]
    s1 = [x - q if x > q // 2 else x for x in s1]
    norm = sum(x * x for x in s1) + sum(x * x for x in s2)
    return len(c) == n and norm <= consts.params(logn).bound and all(abs(x) <= (q - 1) // 2 for x in s2)


def padded_len(length):
    return (length + 15) // 16 * 16


def blocks(addr, length):
    # whole 16-byte blocks that hold the byte range
    if length == 0:
        return addr & ~15, 0
    first = addr & ~15
    last = (addr + length + 15) & ~15
    return first, last - first


class Case:
    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random("%s-%d" % (name, seed))
        self.seed = seed
        self.model = engine.Engine(CFG)
        self.lines = []
        self.next_addr = DATA_BASE
        self.next_tag = 0x7A000001
        self.jobs = 0
        self.keys = {}
        self.keygen_limit = KEYGEN_LIMIT_RESET
        self.info = {}

    # memory

    def alloc(self, length, offset=0, cross_4k=False):
        addr = (self.next_addr + 15) & ~15
        if cross_4k:
            addr = ((addr + 0xFFF) & ~0xFFF) + 0x1000 - 24
        addr += offset
        self.next_addr = addr + length + 64
        return addr

    def preload(self, addr, data):
        for start in range(0, len(data), 64):
            self.lines.append("M %x %s" % (addr + start, bytes(data[start:start + 64]).hex()))

    def buffer(self, data, offset=0, cross_4k=False):
        addr = self.alloc(len(data), offset, cross_4k)
        self.preload(addr, data)
        return addr

    def sig_buffer(self, logn):
        # filled with a pattern, so a write that should not happen is visible
        length = padded_len(engine.SALT_BYTES + 2 * (1 << logn))
        addr = self.alloc(length)
        self.preload(addr, bytes(self.rng.getrandbits(8) for _ in range(length)))
        return addr, length

    def message(self, length=48, offset=None, cross_4k=False):
        msg = bytes(self.rng.getrandbits(8) for _ in range(length))
        if offset is None:
            offset = self.rng.randrange(16)
        return msg, self.buffer(msg, offset, cross_4k)

    def param(self, name, value):
        self.lines.append("P %s %x" % (name, value))

    # jobs

    def job(self, queue, opcode, status, logn=0, slot=0, half=0, msg_addr=0, msg_len=0, key_addr=0,
            sig_addr=0, sig_len=0, alt=NO_ALT, restarts=0, flags=0, out=None, reads=(), writes=(),
            tag=None, key_logn=None, desc_flags=0, export_addr=0, expect=(), keep=()):
        ident = self.jobs
        self.jobs += 1
        if tag is None:
            tag = self.next_tag
            self.next_tag += 0x10101
        self.lines.append("J %x %x %x %x %x %x %x %x %x %x %x %x %x %x %x %x %x %x %x" % (
            ident, queue, opcode, logn, slot, half, tag & 0xFFFFFFFF, msg_addr, msg_len, key_addr,
            sig_addr, sig_len, status, alt, restarts, flags, logn if key_logn is None else key_logn,
            desc_flags, export_addr))
        self.info[ident] = {"logn": logn, "key_addr": key_addr, "sig_addr": sig_addr, "export_addr": export_addr,
                            "msg_addr": msg_addr, "out": out, "expect": list(expect)}
        if out is not None:
            self.lines.append("O %x %s" % (ident, out.hex()))
        for addr, data in expect:
            self.lines.append("E %x %x %s" % (ident, addr, bytes(data).hex()))
        for addr, data in keep:
            self.lines.append("K %x %x %s" % (ident, addr, bytes(data).hex()))
        for addr, length in reads:
            first, size = blocks(addr, length)
            if size:
                self.lines.append("R %x %x %x" % (ident, first, size))
        for addr, length in writes:
            self.lines.append("W %x %x %x" % (ident, addr, length))
        return ident

    def trng_block(self):
        words = [self.rng.getrandbits(64) for _ in range(TRNG_WORDS)]
        for word in words:
            self.lines.append("T %016x" % word)
        return b"".join(word.to_bytes(8, "little") for word in words)

    def key(self, logn, label):
        if (logn, label) not in self.keys:
            self.keys[(logn, label)] = ntru.keygen(logn, seed="%s-%d-%s" % (self.name, self.seed, label))
        return self.keys[(logn, label)]

    def load_key(self, queue, slot, half, logn, key=None, label="a", image=None, key_offset=0):
        if image is None:
            f, g, F, G = key if key is not None else self.key(logn, label)
            image = engine.key_image(f, g, F, G)
        else:
            size = 2 << logn
            f, g, F, G = (engine.decode_coefs(image[k:k + size]) for k in range(0, 4 * size, size))
        addr = self.buffer(image) + key_offset
        desc_ok = (consts.MIN_LOGN <= logn <= CFG["max_logn"] and slot < CFG["key_slots"] and half < 2
                   and not (logn == CFG["max_logn"] and half == 1) and key_offset == 0)
        if desc_ok:
            done, _ = self.model.load_key(slot, half, logn, f, g, F, G)
            reads = [(addr, 8 << logn)]
        else:
            done = engine.Completion(INVALID)
            reads = []
        return self.job(queue, OP_LOAD_KEY, done.status, logn=logn, slot=slot, half=half, key_addr=addr,
                        reads=reads)

    def _sign_job(self, queue, opcode, slot, half, done, sig, msg, msg_addr, sig_offset=0, key_addr=0, expect=None):
        key = self.model.regions.get((slot, half)) if slot < CFG["key_slots"] and half < 2 else None
        logn = key.logn if key is not None else 3
        sig_addr, sig_len = self.sig_buffer(logn)
        sig_addr += sig_offset
        flags = 0
        out = None
        reads = []
        writes = []
        if done.status != INVALID:
            reads = [(msg_addr, len(msg))]
            writes = [(sig_addr, sig_len)]
        status = done.status
        if expect is not None and status == OK:
            status, flags = expect, FLAG_UNDEFINED
        elif status == OK:
            out = sig + bytes(sig_len - len(sig))
            if not plain_check(key.h, msg, sig, logn):
                raise RuntimeError("model signature of %s fails the plain check" % self.name)
        return self.job(queue, opcode, status, slot=slot, half=half, msg_addr=msg_addr, msg_len=len(msg),
                        key_addr=key_addr, sig_addr=sig_addr, sig_len=sig_len, restarts=done.restarts,
                        flags=flags, out=out, reads=reads, writes=writes, key_logn=logn)

    def sign_det(self, queue, slot, half, msg=None, msg_addr=None, sig_offset=0, key_addr=0, expect=None,
                 compare=None):
        if msg is None:
            msg, msg_addr = self.message()
        if sig_offset:
            done, sig = engine.Completion(INVALID), b""
        else:
            done, sig = self.model.sign_det(slot, half, msg)
        ident = self._sign_job(queue, OP_SIGN_DET, slot, half, done, sig, msg, msg_addr, sig_offset, key_addr,
                               expect)
        if compare is not None and done.status == OK:
            self.lines.append("S %x %s" % (ident, compare))
        return ident

    def sign(self, queue, slot, half, msg=None, msg_addr=None):
        if msg is None:
            msg, msg_addr = self.message()
        if self.model.region_valid(slot, half) if slot < CFG["key_slots"] and half < 2 else False:
            trng = self.trng_block()
            done, sig = self.model.sign_trng(slot, half, msg, trng)
        else:
            done, sig = engine.Completion(INVALID), b""
        return self._sign_job(queue, OP_SIGN, slot, half, done, sig, msg, msg_addr)

    def verify(self, queue, logn, h, msg, sig, msg_addr=None, status=None):
        if msg_addr is None:
            msg_addr = self.buffer(msg, self.rng.randrange(16))
        pk_addr = self.buffer(engine.encode_coefs(h, signed=False))
        sig_addr = self.buffer(sig)
        if status is None:
            status = self.model.verify(logn, h, msg, sig)[0].status
        return self.job(queue, OP_VERIFY, status, logn=logn, msg_addr=msg_addr, msg_len=len(msg),
                        key_addr=pk_addr, sig_addr=sig_addr, sig_len=len(sig),
                        reads=[(msg_addr, len(msg)), (pk_addr, 2 << logn), (sig_addr, len(sig))])

    def keygen_words(self):
        words = [self.rng.getrandbits(64) for _ in range(KEYGEN_TRNG_WORDS)]
        for word in words:
            self.lines.append("T %016x" % word)
        return b"".join(word.to_bytes(8, "little") for word in words)

    def pattern(self, length):
        return bytes(self.rng.getrandbits(8) for _ in range(length))

    def keygen(self, queue, slot, half, logn, seed=None, trng=False, export=True, flags_high=0, key_offset=0,
               export_offset=0, seed_offset=None, stopped=None, forced=None):
        # stopped names the status of a job cut off by the test (ABORTED or DMA_ERROR), whose buffers are then
        # undefined and whose regions end empty; forced is the restart count of a job whose expansion checks
        # the test makes fail
        # buffers of a logn the descriptor rejects take the size of logn 2
        n = 1 << (logn if consts.MIN_LOGN <= logn <= CFG["max_logn"] else consts.MIN_LOGN)
        desc_flags = (0 if trng else KEYGEN_MEMORY_SEED) | (KEYGEN_EXPORT if export else 0) | flags_high << 2
        pk_len = padded_len(2 * n)
        pk_fill = self.pattern(pk_len)
        key_addr = self.buffer(pk_fill) + key_offset
        image_fill = self.pattern(8 * n)
        export_addr = self.buffer(image_fill) + export_offset
        msg_addr = 0
        if not trng:
            if seed is None:
                seed = self.pattern(keygen_model.SEED_BYTES)
            msg_addr = self.buffer(seed, self.rng.randrange(16) if seed_offset is None else seed_offset)
        desc_ok = (consts.MIN_LOGN <= logn <= CFG["max_logn"] and slot < CFG["key_slots"] and half < 2
                   and not (logn == CFG["max_logn"] and half == 1) and key_offset % 16 == 0
                   and not (export and export_offset % 16))
        keep = [(key_addr - key_offset, pk_fill), (export_addr - export_offset, image_fill)]
        if not desc_ok:
            return self.job(queue, OP_KEYGEN, INVALID, logn=logn, slot=slot, half=half, msg_addr=msg_addr,
                            key_addr=key_addr, desc_flags=desc_flags, export_addr=export_addr, keep=keep)

        if trng:
            seed = self.keygen_words()
        reads = [] if trng else [(msg_addr, keygen_model.SEED_BYTES)]
        writes = [(key_addr, pk_len)] + ([(export_addr, 8 * n)] if export else [])
        if stopped is not None:
            self.model.wipe_named(slot, half, logn)
            return self.job(queue, OP_KEYGEN, stopped, logn=logn, slot=slot, half=half, msg_addr=msg_addr,
                            key_addr=key_addr, flags=FLAG_UNDEFINED, reads=reads, writes=writes,
                            desc_flags=desc_flags, export_addr=export_addr)

        if forced is not None:
            self.model.wipe_named(slot, half, logn)
            return self.job(queue, OP_KEYGEN, INVALID, logn=logn, slot=slot, half=half, msg_addr=msg_addr,
                            key_addr=key_addr, restarts=forced, reads=reads, desc_flags=desc_flags,
                            export_addr=export_addr, keep=keep)
        done, out = self.model.keygen(slot, half, logn, seed, export, max(self.keygen_limit, 1))
        if done.status != OK:
            return self.job(queue, OP_KEYGEN, done.status, logn=logn, slot=slot, half=half, msg_addr=msg_addr,
                            key_addr=key_addr, restarts=done.restarts, reads=reads, desc_flags=desc_flags,
                            export_addr=export_addr, keep=keep)
        expect = [(key_addr, out[:2 * n] + bytes(pk_len - 2 * n))]
        if export:
            expect.append((export_addr, out[2 * n:]))
        return self.job(queue, OP_KEYGEN, OK, logn=logn, slot=slot, half=half, msg_addr=msg_addr,
                        key_addr=key_addr, restarts=done.restarts, reads=reads, writes=writes,
                        desc_flags=desc_flags, export_addr=export_addr, expect=expect)

    def zeroize(self, queue, slot, half):
        done, _ = self.model.zeroize(slot, half)
        return self.job(queue, OP_ZEROIZE, done.status, slot=slot, half=half)

    def raw(self, queue, opcode, logn=0, slot=0, half=0, status=INVALID, msg_addr=0, msg_len=0, key_addr=0,
            sig_addr=0, tag=None):
        return self.job(queue, opcode, status, logn=logn, slot=slot, half=half, msg_addr=msg_addr,
                        msg_len=msg_len, key_addr=key_addr, sig_addr=sig_addr, tag=tag)

    # signatures made by the model alone, as VERIFY inputs

    def public_key(self, logn, label="a"):
        f, g, _, _ = self.key(logn, label)
        return ntt.public_key(f, g)

    def model_signature(self, logn, msg, label="a"):
        scratch = engine.Engine(CFG)
        f, g, F, G = self.key(logn, label)
        scratch.load_key(0, 0, logn, f, g, F, G)
        trng = bytes(self.rng.getrandbits(8) for _ in range(engine.TRNG_BYTES))
        done, sig = scratch.sign_trng(0, 0, msg, trng)
        assert done.status == OK
        return sig

    def alternate(self, ident, restarts, sig, sig_len):
        self.lines.append("A %x %x %s" % (ident, restarts, (sig + bytes(sig_len - len(sig))).hex()))

    def write(self, out_dir):
        with open(os.path.join(out_dir, self.name + ".txt"), "w") as out:
            out.write("P build %x\n" % build_value(CFG))
            out.write("\n".join(self.lines) + "\n")


def norm_of(h, msg, sig, logn):
    c = engine.target(sig[:engine.SALT_BYTES], msg, logn)
    s2 = engine.decode_coefs(sig[engine.SALT_BYTES:])
    return ntt.verify(list(h), c, s2, consts.params(logn).bound)[2]


def shifted_signature(case, logn, msg, sig, low, high, label="a"):
    # add (0, f a) to the preimage, which moves s1 by -g a and keeps it a
    # solution, until the squared norm lands in (low, high]
    f, g, _, _ = case.key(logn, label)
    h = case.public_key(logn, label)
    n = 1 << logn
    s2 = engine.decode_coefs(sig[engine.SALT_BYTES:])
    for scale in range(1, 200):
        for shift in range(n):
            a = [0] * n
            a[shift] = scale
            moved = [x + y for x, y in zip(s2, ntru.poly_mul(f, a))]
            if any(abs(x) > (consts.Q - 1) // 2 for x in moved):
                continue
            candidate = sig[:engine.SALT_BYTES] + engine.encode_coefs(moved)
            norm = norm_of(h, msg, candidate, logn)
            if low < norm <= high:
                return candidate, norm
    raise RuntimeError("no signature with a norm in (%d, %d]" % (low, high))


def restart_message(case, slot, half, want, limit=0xFFFF, length=48):
    # a message whose SIGN_DET needs exactly `want` restarts under the default limit
    probe = engine.Engine(CFG)
    probe.regions = dict(case.model.regions)
    for _ in range(4000):
        msg = bytes(case.rng.getrandbits(8) for _ in range(length))
        done, _ = probe.sign_det(slot, half, msg)
        if done.status == OK and done.restarts == want:
            return msg
    raise RuntimeError("no message with %d restarts" % want)


# tests

def verify_good_and_tampered(case):
    for logn in (2, 3):
        h = case.public_key(logn)
        msg = bytes(case.rng.getrandbits(8) for _ in range(48))
        sig = case.model_signature(logn, msg)
        case.verify(0, logn, h, msg, sig)
        bad = bytearray(sig)
        bad[engine.SALT_BYTES] ^= 1
        case.verify(0, logn, h, msg, bytes(bad))
        bad = bytearray(sig)
        bad[3] ^= 0x80
        case.verify(0, logn, h, msg, bytes(bad))
        case.verify(0, logn, h, msg[:-1] + bytes([msg[-1] ^ 1]), sig)
        wide = list(h)
        wide[1] = consts.Q
        case.verify(0, logn, wide, msg, sig)
        s2 = engine.decode_coefs(sig[engine.SALT_BYTES:])
        s2[0] = (consts.Q + 1) // 2
        case.verify(0, logn, h, msg, sig[:engine.SALT_BYTES] + engine.encode_coefs(s2))
        empty = b""
        case.verify(0, logn, h, empty, case.model_signature(logn, empty))
    # several at once in one queue
    case.param("serial", 14)
    for logn in (2, 3):
        h = case.public_key(logn)
        for length in (1, 135, 136):
            msg = bytes(case.rng.getrandbits(8) for _ in range(length))
            case.verify(1, logn, h, msg, case.model_signature(logn, msg))


def zeroize_then_sign_invalid(case):
    for slot, half, logn in ((0, 0, 2), (1, 1, 3)):
        case.load_key(0, slot, half, logn)
        case.sign_det(0, slot, half)
        case.zeroize(0, slot, half)
        case.sign_det(0, slot, half)
        case.sign(0, slot, half)
        case.zeroize(0, slot, half)


def invalid_descriptors(case):
    msg, msg_addr = case.message()
    sig_addr, _ = case.sig_buffer(3)
    key_addr = case.buffer(bytes(64))
    # 0x06 is KEYGEN, so 0x07 stands for the codes above it
    for opcode in (0x00, 0x07, 0x80, 0xFF):
        case.raw(0, opcode, logn=2, msg_addr=msg_addr, msg_len=48, key_addr=key_addr, sig_addr=sig_addr)
    for logn in (0, 1, 11, 15):
        case.raw(0, OP_LOAD_KEY, logn=logn, key_addr=key_addr)
        case.raw(0, OP_VERIFY, logn=logn, key_addr=key_addr, sig_addr=sig_addr, msg_addr=msg_addr, msg_len=48)
    for opcode in (OP_LOAD_KEY, OP_SIGN, OP_SIGN_DET, OP_ZEROIZE):
        case.raw(0, opcode, logn=2, slot=2, key_addr=key_addr, sig_addr=sig_addr, msg_addr=msg_addr, msg_len=48)
        case.raw(0, opcode, logn=2, slot=0xFF, key_addr=key_addr, sig_addr=sig_addr, msg_addr=msg_addr,
                 msg_len=48)
        case.raw(0, opcode, logn=2, half=2, key_addr=key_addr, sig_addr=sig_addr, msg_addr=msg_addr, msg_len=48)
    case.raw(0, OP_LOAD_KEY, logn=CFG["max_logn"], half=1, key_addr=key_addr)
    # empty regions
    case.raw(0, OP_SIGN, slot=0, half=0, sig_addr=sig_addr, msg_addr=msg_addr, msg_len=48)
    case.raw(0, OP_SIGN_DET, slot=1, half=1, sig_addr=sig_addr, msg_addr=msg_addr, msg_len=48)
    # misaligned buffers
    case.load_key(0, 0, 0, 2, key_offset=8)
    case.raw(0, OP_VERIFY, logn=2, key_addr=key_addr + 4, sig_addr=sig_addr, msg_addr=msg_addr, msg_len=48)
    case.raw(0, OP_VERIFY, logn=2, key_addr=key_addr, sig_addr=sig_addr + 1, msg_addr=msg_addr, msg_len=48)
    case.load_key(0, 0, 0, 2)
    case.sign_det(0, 0, 0, sig_offset=8)
    case.raw(0, OP_SIGN, slot=0, half=0, sig_addr=sig_addr + 2, msg_addr=msg_addr, msg_len=48)
    # fields an opcode does not use are ignored, and so is their alignment
    case.job(0, OP_ZEROIZE, OK, logn=0, slot=1, half=0, key_addr=key_addr + 3, sig_addr=sig_addr + 5,
             msg_addr=msg_addr, msg_len=7)
    case.job(0, OP_ZEROIZE, OK, logn=15, slot=1, half=1)
    case.model.zeroize(1, 0)
    case.model.zeroize(1, 1)
    case.sign_det(0, 0, 0, key_addr=key_addr + 9)


def load_key_regions(case):
    plan = ((0, 0, 2, "a"), (0, 1, 3, "a"), (1, 0, 3, "b"), (1, 1, 2, "b"))
    for slot, half, logn, label in plan:
        case.load_key(0, slot, half, logn, label=label)
    msg, msg_addr = case.message()
    for slot, half, _, _ in plan:
        case.sign_det(0, slot, half, msg, msg_addr)
    case.load_key(0, 0, 0, 3, label="c")
    case.sign_det(0, 0, 0, msg, msg_addr)
    case.sign_det(0, 0, 1, msg, msg_addr)


def sign_det_messages(case):
    case.load_key(0, 0, 0, 2, label="a")
    case.load_key(0, 1, 1, 2, label="a")
    case.load_key(0, 0, 1, 3, label="a")
    case.load_key(0, 1, 0, 3, label="a")
    messages = [case.message(length) for length in (0, 1, 47, 135, 136, 137)]
    messages.append(case.message(200, offset=5, cross_4k=True))
    outputs = {}
    for slot, half in ((0, 0), (1, 1), (0, 1), (1, 0)):
        for msg, msg_addr in messages:
            case.sign_det(0, slot, half, msg, msg_addr)
            done, sig = case.model.sign_det(slot, half, msg)
            outputs.setdefault((half == slot, msg), set()).add((done.status, done.restarts, sig))
    # one key in two slots signs every message identically
    assert all(len(seen) == 1 for seen in outputs.values())
    case.param("serial", case.jobs)
    # repeats, posted together in one queue
    for msg, _ in messages[:4]:
        case.sign_det(2, 0, 0, msg, case.buffer(msg, 7))
        case.sign_det(2, 0, 1, msg, case.buffer(msg, 9))


def sign_trng(case):
    case.load_key(0, 0, 0, 2)
    case.load_key(0, 1, 0, 3)
    for slot in (0, 1):
        for length in (0, 48, 137):
            msg, msg_addr = case.message(length)
            case.sign(0, slot, 0, msg, msg_addr)
    case.param("serial", case.jobs)
    for _ in range(3):
        case.sign(3, 0, 0)
    case.sign_det(3, 1, 0)


def bad_key_invalid(case):
    f, g, F, G = case.key(2, "a")
    roots = [r for r in range(consts.Q) if (pow(r, 4, consts.Q) + 1) % consts.Q == 0]
    f_zero = [-roots[0], 1, 0, 0]
    case.load_key(0, 0, 0, 2, key=(f, g, F, G))
    case.sign_det(0, 0, 0)
    case.load_key(0, 0, 0, 2, key=(f_zero, g, F, G))
    case.sign_det(0, 0, 0)
    case.load_key(0, 0, 1, 2, key=(f, g, [F[0] + 1] + F[1:], G))
    case.sign_det(0, 0, 1)
    f3, g3, F3, G3 = case.key(3, "b")
    case.load_key(0, 1, 0, 3, key=(f3, g3, G3, F3))
    case.sign_det(0, 1, 0)
    case.load_key(0, 1, 1, 3, image=bytes(64))
    case.sign(0, 1, 1)
    case.load_key(0, 1, 1, 2, image=bytes(32))
    case.sign_det(0, 1, 1)
    case.load_key(0, 0, 0, 2, key=(f, g, F, G))
    case.sign_det(0, 0, 0)


def restart_limit_one(case):
    case.load_key(0, 0, 0, 2)
    case.load_key(0, 1, 0, 3)
    one = restart_message(case, 0, 0, 1)
    two = restart_message(case, 0, 0, 2)
    none = restart_message(case, 0, 0, 0)
    three_one = restart_message(case, 1, 0, 1)
    steps = []
    for limit, msg, slot in ((1, one, 0), (1, none, 0), (0, one, 0), (1, three_one, 1), (2, two, 0),
                             (2, one, 0), (0xFFFF, two, 0)):
        case.model.restart_limit = limit
        msg_addr = case.buffer(msg, case.rng.randrange(16))
        ident = case.sign_det(0, slot, 0, msg, msg_addr)
        steps.append((ident, limit))
    for ident, limit in steps:
        case.param("limit_%d" % ident, limit)


def two_degrees(case):
    case.load_key(0, 0, 0, 2)
    case.load_key(0, 1, 0, 3)
    low = consts.params(2).bound
    high = consts.params(3).bound
    msg2 = bytes(case.rng.getrandbits(8) for _ in range(48))
    msg3 = bytes(case.rng.getrandbits(8) for _ in range(48))
    sig2 = case.model_signature(2, msg2)
    sig3 = case.model_signature(3, msg3)
    far2, norm2 = shifted_signature(case, 2, msg2, sig2, low, high)
    far3, norm3 = shifted_signature(case, 3, msg3, sig3, low, high)
    case.param("serial", case.jobs)
    first = case.jobs
    case.sign_det(0, 1, 0)
    case.verify(1, 2, case.public_key(2), msg2, sig2)
    case.verify(1, 2, case.public_key(2), msg2, far2)
    case.verify(1, 3, case.public_key(3), msg3, far3)
    case.sign_det(0, 0, 0)
    case.verify(1, 3, case.public_key(3), msg3, sig3)
    case.param("overlap_f", first)
    case.param("overlap_v", first + 1)
    case.param("norm_far2", norm2)
    case.param("norm_far3", norm3)


def reset_mid_traffic(case):
    case.load_key(0, 0, 0, 2)
    case.load_key(0, 1, 0, 3)
    case.param("serial", case.jobs)
    # in flight at the reset, expectations dropped
    case.sign(0, 1, 0)
    case.sign_det(0, 0, 0)
    h = case.public_key(2)
    msg = bytes(case.rng.getrandbits(8) for _ in range(300))
    case.verify(1, 2, h, msg, case.model_signature(2, msg))
    case.zeroize(2, 1, 1)
    case.param("after_reset", case.jobs)
    # after the reset every region is empty
    case.model = engine.Engine(CFG)
    case.sign_det(0, 0, 0)
    case.load_key(0, 0, 0, 2)
    case.sign_det(0, 0, 0)
    case.param("trng_after_reset", 13)
    case.sign(0, 0, 0)
    case.verify(1, 2, h, msg, case.model_signature(2, msg))


def abort_cases(case):
    case.load_key(0, 0, 0, 2)
    case.load_key(0, 1, 0, 3)
    case.param("serial", case.jobs)
    # head buffer, dispatch held off
    case.param("head", case.jobs)
    case.job(0, OP_SIGN_DET, ABORTED, slot=0, half=0, msg_addr=case.message()[1], msg_len=48,
             sig_addr=case.sig_buffer(2)[0], sig_len=48)
    case.param("after_head", case.jobs)
    case.sign_det(0, 0, 0)
    # in flight, the job may finish before a safe point
    msg, msg_addr = case.message()
    done, sig = case.model.sign_det(1, 0, msg)
    sig_addr, sig_len = case.sig_buffer(3)
    case.param("flight", case.jobs)
    case.job(0, OP_SIGN_DET, ABORTED, slot=1, half=0, msg_addr=msg_addr, msg_len=48, sig_addr=sig_addr,
             sig_len=sig_len, alt=OK, restarts=done.restarts, flags=FLAG_UNDEFINED,
             out=sig + bytes(sig_len - len(sig)), reads=[(msg_addr, 48)], writes=[(sig_addr, sig_len)])
    case.sign_det(0, 1, 0)
    # posted with fetch disabled
    case.param("unfetched", case.jobs)
    case.job(1, OP_SIGN_DET, ABORTED, slot=1, half=0, msg_addr=case.buffer(msg), msg_len=48,
             sig_addr=case.sig_buffer(3)[0], sig_len=64)
    # ZEROIZE with a pending abort, before dispatch and in flight
    case.param("zeroize_head", case.jobs)
    case.zeroize(2, 0, 0)
    case.sign_det(2, 0, 0)
    case.param("zeroize_flight", case.jobs)
    case.zeroize(2, 1, 0)
    case.sign_det(2, 1, 0)
    case.param("outside", case.jobs)


def const_write_wipes_keys(case):
    case.load_key(0, 0, 0, 2)
    case.load_key(0, 1, 1, 3)
    case.sign_det(0, 0, 0)
    case.param("after_write", case.jobs)
    case.model = engine.Engine(CFG)
    case.sign_det(0, 0, 0)
    case.sign(0, 1, 1)
    case.load_key(0, 0, 0, 2)
    case.sign_det(0, 0, 0)


def slave_error_on_signature_write(case):
    case.load_key(0, 0, 0, 2)
    case.load_key(0, 1, 0, 3)
    plain = restart_message(case, 0, 0, 0)
    plain3 = restart_message(case, 1, 0, 0)
    case.param("serial", case.jobs)
    for slot, msg, resp in ((0, plain, 2), (1, plain3, 3)):
        msg_addr = case.buffer(msg, 3)
        ident = case.sign_det(0, slot, 0, msg, msg_addr, expect=DMA_ERROR)
        case.param("error_%d" % ident, resp)
    case.param("clean", case.jobs)
    case.sign_det(0, 0, 0, plain, case.buffer(plain, 3))
    case.sign(0, 1, 0)


def full_completion_ring(case):
    case.param("fillers", 254)
    for k in range(254):
        case.raw(k % 4, OP_NONE, tag=0x0F000000 + k)
    case.load_key(0, 0, 0, 2)
    case.param("stalled", case.jobs)
    h = case.public_key(2)
    msg = bytes(case.rng.getrandbits(8) for _ in range(48))
    case.verify(1, 2, h, msg, case.model_signature(2, msg))
    case.zeroize(2, 1, 1)
    case.sign_det(0, 0, 0)
    case.param("queued", case.jobs)
    case.verify(1, 2, h, msg, case.model_signature(2, msg))
    case.raw(3, OP_NONE, tag=0x0F0000FF)


def bus_timeout(case):
    case.param("timeout", 0xC8)
    # AR and R on a LOAD_KEY read, AW, W and B on a signature write, then AW, W and B on a completion write
    for phase in range(8):
        case.param("phase_%d" % phase, case.jobs)
        case.model = engine.Engine(CFG)
        if phase < 5:
            case.load_key(0, 0, 0, 2)
        if 2 <= phase < 5:
            case.sign_det(0, 0, 0)
        if phase >= 5:
            case.zeroize(0, 0, 0)
        case.zeroize(1, 1, 0)


TESTS = {
    "verify_good_and_tampered": verify_good_and_tampered,
    "zeroize_then_sign_invalid": zeroize_then_sign_invalid,
    "invalid_descriptors": invalid_descriptors,
    "load_key_regions": load_key_regions,
    "sign_det_messages": sign_det_messages,
    "sign_trng": sign_trng,
    "bad_key_invalid": bad_key_invalid,
    "restart_limit_one": restart_limit_one,
    "two_degrees": two_degrees,
    "reset_mid_traffic": reset_mid_traffic,
    "abort_cases": abort_cases,
    "const_write_wipes_keys": const_write_wipes_keys,
    "slave_error_on_signature_write": slave_error_on_signature_write,
    "full_completion_ring": full_completion_ring,
    "bus_timeout": bus_timeout,
}


def group_tests(full=True):
    # each cases_<group>.py beside this file adds its own TESTS, and those of its FULL_TESTS only when asked
    found = {}
    here = os.path.dirname(os.path.abspath(__file__))
    sys.path.insert(0, here)
    for file in sorted(os.listdir(here)):
        if file.startswith("cases_") and file.endswith(".py"):
            module = importlib.import_module(file[:-3])
            for name in module.TESTS:
                if name in TESTS or name in found:
                    raise SystemExit("test %s is defined twice" % name)
            found.update({name: build for name, build in module.TESTS.items()
                          if full or name not in getattr(module, "FULL_TESTS", ())})
    return found


def write_constants(out_dir):
    os.makedirs(out_dir, exist_ok=True)
    image = consts.image(CFG)
    keygen_page = consts.keygen_image(consts.keygen_tables(CFG["max_logn"]), CFG)
    with open(os.path.join(out_dir, "const.txt"), "w") as out:
        for word in sorted(image):
            out.write("%x %08x\n" % (word, image[word]))
        # page 1 as page * 8192 + index, which the testbench writes through CONST_PAGE
        for word in sorted(keygen_page):
            out.write("%x %08x\n" % (consts.CW_KG_PAGE * consts.CONST_PAGE_WORDS + word, keygen_page[word]))


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--list", action="store_true", help="print the test names and stop")
    parser.add_argument("--build", default="2,2,2,10",
                        help="SAMPLER_LANES,FP_PIPES,KEY_SLOTS,MAX_LOGN of the testbench build")
    parser.add_argument("--only", nargs="+", help="write these tests only, also those kept for make test-full")
    args = parser.parse_args()
    if args.list:
        print("\n".join(list(TESTS) + list(group_tests())))
        return
    CFG.update(zip(BUILD_FIELDS, (int(value) for value in args.build.split(","))))
    write_constants(args.out)

    tests = dict(TESTS)
    tests.update(group_tests(full=bool(args.only)))
    if args.only:
        missing = [name for name in args.only if name not in tests]
        if missing:
            raise SystemExit("no such test: %s" % " ".join(missing))
        tests = {name: tests[name] for name in args.only}
    for name, build in tests.items():
        case = Case(name, args.seed)
        build(case)
        case.write(args.out)
    print("wrote %d tests to %s" % (len(tests), args.out))


if __name__ == "__main__":
    main()
