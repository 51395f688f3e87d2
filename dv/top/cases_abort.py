import functools

import gen_cases
from gen_cases import (ABORTED, CFG, FLAG_UNDEFINED, OK, OP_LOAD_KEY, OP_SIGN, OP_SIGN_DET, OP_VERIFY, engine,
                       padded_len, restart_message)

UNKNOWN_OPCODES = (0x00, 0x07, 0x80, 0xFF)

# landing points, per mille of the reference interval
SPREAD = (200, 500, 800)
SAMPLING_SPREAD = (300, 500, 700)

# the reference interval runs from the job's dispatch to the completion write (from the descriptor's arrival
# for a VERIFY), or from the end of the job's data read (message or key source) to its first output write, or
# to its completion write for a LOAD_KEY
FROM_DISPATCH = 0
FROM_READ_END = 1

# channels in FAULT.CHANNEL order
CHANNELS = ("AR", "R", "AW", "W", "B")
TIMEOUT = 200


def trng_mark(case, ident):
    case.param("trng_%d" % ident, sum(1 for line in case.lines if line.startswith("T ")))


def land(case, ident, ref, permille, origin):
    case.param("land_%d" % ident, permille)
    case.param("ref_%d" % ident, ref)
    case.param("origin_%d" % ident, origin)


def sign(case, queue, slot, half, msg, msg_addr):
    # the TRNG block a SIGN takes is appended to the stream before the job record
    position = sum(1 for line in case.lines if line.startswith("T "))
    ident = case.sign(queue, slot, half, msg, msg_addr)
    case.param("trng_%d" % ident, position)
    return ident


def aborted_sign(case, queue, opcode, slot, half, msg, msg_addr):
    logn = case.model.regions[(slot, half)].logn
    sig_addr, sig_len = case.sig_buffer(logn)
    position = sum(1 for line in case.lines if line.startswith("T "))
    if opcode == OP_SIGN:
        case.trng_block()
    ident = case.job(queue, opcode, ABORTED, slot=slot, half=half, msg_addr=msg_addr, msg_len=len(msg),
                     sig_addr=sig_addr, sig_len=sig_len, flags=FLAG_UNDEFINED, reads=[(msg_addr, len(msg))],
                     writes=[(sig_addr, sig_len)], key_logn=logn)
    if opcode == OP_SIGN:
        case.param("trng_%d" % ident, position)
    return ident


def aborted_load_key(case, queue, slot, half, logn, label="a"):
    addr = case.buffer(engine.key_image(*case.key(logn, label)))
    ident = case.job(queue, OP_LOAD_KEY, ABORTED, logn=logn, slot=slot, half=half, key_addr=addr,
                     reads=[(addr, 8 << logn)])
    # the regions being expanded end empty
    case.model.zeroize(slot, half)
    return ident


def aborted_verify(case, queue, logn, h, msg, sig):
    msg_addr = case.buffer(msg, case.rng.randrange(16))
    pk_addr = case.buffer(engine.encode_coefs(h, signed=False))
    sig_addr = case.buffer(sig)
    return case.job(queue, OP_VERIFY, ABORTED, logn=logn, msg_addr=msg_addr, msg_len=len(msg), key_addr=pk_addr,
                    sig_addr=sig_addr, sig_len=len(sig),
                    reads=[(msg_addr, len(msg)), (pk_addr, 2 << logn), (sig_addr, len(sig))])


def long_message(case, length):
    return bytes(case.rng.getrandbits(8) for _ in range(length))


# ABORT of every opcode at a spread of points, each against the bounds of the job it stops

def abort_latency(case):
    for logn, slot, half in ((3, 0, 0), (2, 1, 1)):
        ref = case.load_key(0, slot, half, logn)
        for permille in SPREAD:
            land(case, aborted_load_key(case, 0, slot, half, logn), ref, permille, FROM_DISPATCH)
            case.sign_det(0, slot, half)
            case.load_key(0, slot, half, logn)

        msg, msg_addr = case.message()
        ref = case.sign_det(0, slot, half, msg, msg_addr)
        for permille in SPREAD:
            land(case, aborted_sign(case, 0, OP_SIGN_DET, slot, half, msg, msg_addr), ref, permille, FROM_DISPATCH)
        ref = sign(case, 0, slot, half, msg, msg_addr)
        for permille in SPREAD:
            land(case, aborted_sign(case, 0, OP_SIGN, slot, half, msg, msg_addr), ref, permille, FROM_DISPATCH)
        case.sign_det(0, slot, half, msg, msg_addr)

        # a long message keeps the VERIFY reading for most of its run
        h = case.public_key(logn)
        text = long_message(case, 3000)
        sig = case.model_signature(logn, text)
        ref = case.verify(1, logn, h, text, sig)
        for permille in SPREAD:
            land(case, aborted_verify(case, 1, logn, h, text, sig), ref, permille, FROM_DISPATCH)
        case.verify(1, logn, h, text, sig)


# ABORT while the signature write holds on its first, a middle and its last beat

def abort_signature_write(case, degrees):
    for logn, slot, half in degrees:
        case.load_key(0, slot, half, logn)
        msg, msg_addr = case.message()
        case.sign_det(0, slot, half, msg, msg_addr)
        beats = padded_len(engine.SALT_BYTES + (2 << logn)) // 16
        for beat in (0, beats // 2, beats - 1):
            ident = aborted_sign(case, 0, OP_SIGN_DET, slot, half, msg, msg_addr)
            case.param("beat_%d" % ident, beat)
        ident = aborted_sign(case, 0, OP_SIGN, slot, half, msg, msg_addr)
        case.param("beat_%d" % ident, beats // 2)
        case.sign_det(0, slot, half, msg, msg_addr)


# ZEROIZE or ABORT landing in ffSampling, timed from the end of the message read

def sampling_message(case, slot, half, logn):
    # at small degrees two norm restarts make the sampling passes most of the job
    if logn <= 3:
        msg = restart_message(case, slot, half, 2)
        return msg, case.buffer(msg, case.rng.randrange(16))
    return case.message()


def mid_sampling(case, degrees, zeroize):
    for logn, slot, half in degrees:
        case.load_key(0, slot, half, logn)
        msg, msg_addr = sampling_message(case, slot, half, logn)
        ref = case.sign_det(0, slot, half, msg, msg_addr)
        for permille, opcode in zip(SAMPLING_SPREAD, (OP_SIGN_DET, OP_SIGN, OP_SIGN_DET)):
            victim = aborted_sign(case, 0, opcode, slot, half, msg, msg_addr)
            land(case, victim, ref, permille, FROM_READ_END)
            if zeroize:
                case.param("zeroize_%d" % victim, case.zeroize(2, slot, half))
                # queued behind the ZEROIZE on its region
                case.sign_det(2, slot, half, msg, msg_addr)
                case.load_key(0, slot, half, logn)
        case.sign_det(0, slot, half, msg, msg_addr)

        # the same during the key expansion of a LOAD_KEY
        ref = case.load_key(0, slot, half, logn)
        victim = aborted_load_key(case, 0, slot, half, logn)
        land(case, victim, ref, 500, FROM_READ_END)
        if zeroize:
            case.param("zeroize_%d" % victim, case.zeroize(2, slot, half))
        case.sign_det(2 if zeroize else 0, slot, half, msg, msg_addr)
        case.load_key(0, slot, half, logn)
        case.sign_det(0, slot, half, msg, msg_addr)


# bus timeout on every channel, in mid-SIGN and in mid-VERIFY, one boot per channel

def bus_fault_sign(case):
    case.param("timeout", TIMEOUT)
    for channel in range(len(CHANNELS)):
        case.model = engine.Engine(CFG)
        case.param("phase_%d" % channel, case.jobs)
        case.load_key(0, 0, 0, 3)
        msg, msg_addr = case.message()
        victim = aborted_sign(case, 0, OP_SIGN_DET, 0, 0, msg, msg_addr)
        case.param("victim_%d" % channel, victim)
        case.zeroize(1, 1, 1)


def bus_fault_verify(case):
    case.param("timeout", TIMEOUT)
    h = case.public_key(3)
    for channel in range(len(CHANNELS)):
        case.model = engine.Engine(CFG)
        case.param("phase_%d" % channel, case.jobs)
        case.load_key(0, 0, 0, 3)
        text = long_message(case, 48 if channel < 2 else 160_000)
        sig = case.model_signature(3, text)
        verify = aborted_verify(case, 1, 3, h, text, sig)
        case.param("verify_%d" % channel, verify)
        # the write channels stall on the signature write of a SIGN_DET that runs beside the VERIFY
        if channel >= 2:
            msg, msg_addr = case.message()
            case.param("victim_%d" % channel, aborted_sign(case, 0, OP_SIGN_DET, 0, 0, msg, msg_addr))
        else:
            case.param("victim_%d" % channel, verify)
        case.zeroize(2, 1, 1)


# ABORT of unknown opcodes in their head buffers, one queue each, then the same opcodes unaborted and F jobs
# on every queue

def abort_unknown_opcode(case):
    _, msg_addr = case.message()
    sig_addr, _ = case.sig_buffer(3)
    key_addr = case.buffer(bytes(64))
    for queue, opcode in enumerate(UNKNOWN_OPCODES):
        case.raw(queue, opcode, logn=2, status=ABORTED, msg_addr=msg_addr, msg_len=48, key_addr=key_addr,
                 sig_addr=sig_addr)
    case.param("after", case.jobs)
    for queue, opcode in enumerate(UNKNOWN_OPCODES):
        case.raw(queue, opcode, logn=2, msg_addr=msg_addr, msg_len=48, key_addr=key_addr, sig_addr=sig_addr)
    case.load_key(1, 0, 0, 2)
    for queue in range(4):
        case.sign_det(queue, 0, 0)


SMALL = ((3, 0, 0), (2, 1, 1))
LARGE = ((9, 1, 0),)

TESTS = {
    "abort_latency": abort_latency,
    "abort_signature_write": functools.partial(abort_signature_write, degrees=SMALL),
    "abort_signature_write_logn9": functools.partial(abort_signature_write, degrees=LARGE),
    "zeroize_mid_sampling": functools.partial(mid_sampling, degrees=SMALL, zeroize=True),
    "zeroize_mid_sampling_logn9": functools.partial(mid_sampling, degrees=LARGE, zeroize=True),
    "abort_mid_sampling": functools.partial(mid_sampling, degrees=SMALL, zeroize=False),
    "abort_mid_sampling_logn9": functools.partial(mid_sampling, degrees=LARGE, zeroize=False),
    "bus_fault_sign": bus_fault_sign,
    "bus_fault_verify": bus_fault_verify,
    "abort_unknown_opcode": abort_unknown_opcode,
}
