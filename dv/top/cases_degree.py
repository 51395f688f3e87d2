import functools

import gen_cases
from gen_cases import CFG, engine

MESSAGES = (0, 33, 48, 137)


def check_degree(logn):
    if logn > CFG["max_logn"]:
        raise SystemExit("degree_%d needs MAX_LOGN %d, the build has %d" % (logn, logn, CFG["max_logn"]))


def degree(case, logn):
    # one key through LOAD_KEY, SIGN_DET, SIGN and VERIFY, with the F jobs of
    # the large degrees kept to two because each takes hundreds of thousands of cycles
    check_degree(logn)
    case.load_key(0, 0, 0, logn)
    case.param("serial", case.jobs)
    msg, msg_addr = case.message(40 + logn)
    case.sign_det(0, 0, 0, msg, msg_addr, compare="degree_%d" % logn)
    _, sig = case.model.sign_det(0, 0, msg)
    case.sign(2, 0, 0)
    if logn <= 8:
        case.sign_det(3, 0, 0, msg, case.buffer(msg, 5), compare="degree_%d" % logn)
    h = case.public_key(logn)
    case.verify(1, logn, h, msg, sig)
    bad = bytearray(sig)
    bad[engine.SALT_BYTES + 2] ^= 0x04
    case.verify(1, logn, h, msg, bytes(bad))


def build_sign_det(case):
    # two keys, each in every region of the build and then swapped, and each
    # message signed from a queue that turns with the region and the message
    messages = [bytes(case.rng.getrandbits(8) for _ in range(length)) for length in MESSAGES]
    for layout in range(2):
        lognb = (2, 3) if layout == 0 else (3, 2)
        case.param("load_%d" % layout, case.jobs)
        for slot in range(CFG["key_slots"]):
            for half in (0, 1):
                case.load_key(0, slot, half, lognb[half])
        case.param("sign_%d" % layout, case.jobs)
        for slot in range(CFG["key_slots"]):
            for half in (0, 1):
                for number, msg in enumerate(messages):
                    # a buffer of its own, because the testbench counts message beats by buffer
                    msg_addr = case.buffer(msg, case.rng.randrange(16))
                    queue = (2 * slot + half + number + layout) % 4
                    case.sign_det(queue, slot, half, msg, msg_addr, compare="logn%d_m%d" % (lognb[half], number))
    case.param("end", case.jobs)


def each_opcode(case, logn):
    # one job of each opcode on one key, one at a time: LOAD_KEY, SIGN_DET, SIGN, VERIFY, then the ZEROIZE
    # of the key, for the degree points of make coverage
    check_degree(logn)
    case.load_key(0, 0, 0, logn)
    msg, msg_addr = case.message(40 + logn)
    case.sign_det(0, 0, 0, msg, msg_addr)
    _, sig = case.model.sign_det(0, 0, msg)
    case.sign(2, 0, 0)
    case.verify(1, logn, case.public_key(logn), msg, sig)
    case.zeroize(3, 0, 0)
    case.param("serial", case.jobs)


TESTS = {"degree_%d" % logn: functools.partial(degree, logn=logn) for logn in range(2, 11)}
TESTS["build_sign_det"] = build_sign_det
TESTS.update({"degree_%d_each_opcode" % logn: functools.partial(each_opcode, logn=logn) for logn in (9, 10)})
# written only when named, for make coverage
FULL_TESTS = {"degree_%d_each_opcode" % logn for logn in (9, 10)}
