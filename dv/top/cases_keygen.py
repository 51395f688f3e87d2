import functools

from cases_corner import VERIFY_TARGET, verify_job, verify_set
from gen_cases import (ABORTED, CFG, DMA_ERROR, KEYGEN_LIMIT_RESET, OK, OP_LOAD_KEY, OP_VERIFY, engine,
                       keygen_model, restart_message)

# phases of rf_kgen that the testbench waits for before it stops a job
PHASE_SAMPLE = 2
PHASE_SOLVE = 4
PHASE_EXPAND = 5
PHASE_OUT_H = 6

# slave errors, as the testbench injects them
ERROR_SEED_READ = 0
ERROR_KEY_WRITE = 1
ERROR_EXPORT_WRITE = 2

SLVERR = 2
DECERR = 3


def find_seed(case, logn, low, high, limit=KEYGEN_LIMIT_RESET, reasons=None):
    # a seed whose KEYGEN rejects between low and high candidates, optionally only for these reasons
    for _ in range(400):
        seed = case.pattern(keygen_model.SEED_BYTES)
        result = keygen_model.generate(logn, seed, limit)
        if not low <= result.rejected <= high:
            continue
        if reasons is not None and any(c.reason not in reasons for c in result.candidates):
            continue
        return seed
    raise RuntimeError("no keygen seed at logn %d with %d to %d rejections" % (logn, low, high))


def generated_key(case, ident):
    # f, g, F and G as the KEYGEN's expected image holds them
    info = case.info[ident]
    size = 2 << info["logn"]
    image = info["expect"][1][1]
    return [engine.decode_coefs(image[k:k + size]) for k in range(0, 4 * size, size)]


def verify_written(case, queue, keygen, sign, msg, msg_addr):
    # a VERIFY that reads the public key the KEYGEN wrote and the signature the SIGN wrote
    logn = case.info[keygen]["logn"]
    h = engine.decode_coefs(case.info[keygen]["expect"][0][1][:2 << logn], signed=False)
    sig_len = engine.SALT_BYTES + (2 << logn)
    sig = case.info[sign]["out"][:sig_len]
    pk_addr = case.info[keygen]["key_addr"]
    sig_addr = case.info[sign]["sig_addr"]
    status = case.model.verify(logn, h, msg, sig)[0].status
    if status != OK:
        raise RuntimeError("the model rejects the signature of the generated key")
    return case.job(queue, OP_VERIFY, status, logn=logn, msg_addr=msg_addr, msg_len=len(msg), key_addr=pk_addr,
                    sig_addr=sig_addr, sig_len=sig_len,
                    reads=[(msg_addr, len(msg)), (pk_addr, 2 << logn), (sig_addr, sig_len)])


def load_exported(case, queue, keygen, slot, half):
    # a LOAD_KEY of the key source image the KEYGEN exported
    logn = case.info[keygen]["logn"]
    addr = case.info[keygen]["export_addr"]
    done, _ = case.model.load_key(slot, half, logn, *generated_key(case, keygen))
    return case.job(queue, OP_LOAD_KEY, done.status, logn=logn, slot=slot, half=half, key_addr=addr,
                    reads=[(addr, 8 << logn)])


def memory_seed(case):
    msg, msg_addr = case.message()
    for logn, slot, half, other in ((2, 0, 0, (1, 0)), (3, 1, 1, (0, 1))):
        keygen = case.keygen(0, slot, half, logn, seed=find_seed(case, logn, 1, 12),
                             flags_high=case.rng.getrandbits(6))
        case.sign_det(0, slot, half, msg, msg_addr)
        sign = case.sign(0, slot, half, msg, msg_addr)
        verify_written(case, 1, keygen, sign, msg, msg_addr)
        load_exported(case, 0, keygen, *other)
        case.sign_det(0, other[0], other[1], msg, msg_addr)
        case.sign_det(0, slot, half, msg, msg_addr)

    # without the export flag export_addr is unused, so its alignment does not matter
    case.keygen(0, 0, 1, 2, export=False, export_offset=4)
    case.sign_det(0, 0, 1, msg, msg_addr)


def trng_seed(case):
    msg, msg_addr = case.message()
    for logn, slot, half in ((2, 0, 0), (3, 1, 1)):
        case.keygen(0, slot, half, logn, trng=True)
        case.sign_det(0, slot, half, msg, msg_addr)
        case.sign(0, slot, half, msg, msg_addr)
    case.keygen(0, 0, 1, 3, trng=True, export=False)
    case.sign_det(0, 0, 1, msg, msg_addr)
    case.keygen(0, 1, 0, 2)
    case.sign(0, 1, 0, msg, msg_addr)


def stopped_keygen(case, slot, half, logn, status, seed_low=1, seed_high=12, trng=False):
    seed = None if trng else find_seed(case, logn, seed_low, seed_high)
    return case.keygen(0, slot, half, logn, seed=seed, trng=trng, stopped=status)


def aborts(case):
    msg, msg_addr = case.message()
    for logn, slot, half in ((3, 0, 0), (2, 1, 1)):
        for phase in (PHASE_SAMPLE, PHASE_SOLVE, PHASE_EXPAND, PHASE_OUT_H):
            case.load_key(0, slot, half, logn)
            case.sign_det(0, slot, half, msg, msg_addr)
            victim = stopped_keygen(case, slot, half, logn, ABORTED)
            case.param("abort_%d" % victim, phase)
            case.sign_det(0, slot, half, msg, msg_addr)
    # the engine generates keys again afterwards
    case.keygen(0, 0, 0, 2, seed=find_seed(case, 2, 0, 4))
    case.sign_det(0, 0, 0, msg, msg_addr)


def zeroize_during_solve(case):
    msg, msg_addr = case.message()
    for logn, slot, half in ((3, 0, 0), (2, 1, 1)):
        case.load_key(0, slot, half, logn)
        victim = stopped_keygen(case, slot, half, logn, ABORTED)
        case.param("cut_%d" % victim, case.zeroize(2, slot, half))
        case.sign_det(2, slot, half, msg, msg_addr)

    # a ZEROIZE of another region stops nothing
    case.load_key(0, 1, 0, 2)
    keygen = case.keygen(0, 0, 0, 3, seed=find_seed(case, 3, 1, 12))
    case.param("beside_%d" % keygen, case.zeroize(2, 1, 0))
    case.sign_det(0, 0, 0, msg, msg_addr)
    case.sign_det(0, 1, 0, msg, msg_addr)


def slave_errors(case):
    msg, msg_addr = case.message()
    for kind, resp in ((ERROR_SEED_READ, SLVERR), (ERROR_KEY_WRITE, DECERR), (ERROR_EXPORT_WRITE, SLVERR),
                       (ERROR_SEED_READ, DECERR)):
        logn, slot, half = (3, 0, 0) if kind != ERROR_KEY_WRITE else (2, 1, 1)
        case.load_key(0, slot, half, logn)
        victim = stopped_keygen(case, slot, half, logn, DMA_ERROR)
        case.param("error_%d" % victim, kind | resp << 8)
        case.sign_det(0, slot, half, msg, msg_addr)
    case.keygen(0, 0, 0, 2, seed=find_seed(case, 2, 0, 4))
    case.sign_det(0, 0, 0, msg, msg_addr)


def bus_timeout(case):
    msg, msg_addr = case.message()
    case.load_key(0, 1, 0, 2)
    case.sign_det(0, 1, 0, msg, msg_addr)
    # the first candidate passes its checks, so the first solve is the one of the key
    case.param("victim", case.keygen(0, 0, 0, 3, seed=find_seed(case, 3, 0, 0)))
    case.param("stalled", case.zeroize(1, 1, 1))
    case.param("after_reset", case.jobs)
    case.model = engine.Engine(CFG)
    case.sign_det(0, 1, 0, msg, msg_addr)
    case.sign_det(0, 0, 0, msg, msg_addr)
    case.keygen(0, 0, 0, 2, seed=find_seed(case, 2, 0, 4))
    case.sign_det(0, 0, 0, msg, msg_addr)


def limit_param(case, ident, name, value):
    case.param("%s_%d" % (name, ident), value)


def limits(case):
    msg, msg_addr = case.message()
    case.param("limit_reset", KEYGEN_LIMIT_RESET)
    case.load_key(0, 0, 0, 2)
    case.sign_det(0, 0, 0, msg, msg_addr)

    # each limit is written before the job after it is posted
    steps = ((2, 3, 9, 2), (0, 2, 2, 3), (3, 2, 2, 3), (2, 2, 2, 2), (KEYGEN_LIMIT_RESET, 5, 12, 2))
    for limit, low, high, logn in steps:
        case.keygen_limit = limit
        keygen = case.keygen(0, 0, 0, logn, seed=find_seed(case, logn, low, high))
        limit_param(case, keygen, "klimit", limit)
        case.sign_det(0, 0, 0, msg, msg_addr)

    # RESTART_LIMIT stops a SIGN_DET and KEYGEN_LIMIT does not
    case.load_key(0, 1, 0, 3)
    one = restart_message(case, 1, 0, 1)
    two = restart_message(case, 1, 0, 2)
    case.keygen_limit = 1
    case.model.restart_limit = 1
    first = case.sign_det(0, 1, 0, one, case.buffer(one, 5))
    limit_param(case, first, "klimit", 1)
    limit_param(case, first, "rlimit", 1)
    case.model.restart_limit = 0xFFFF
    second = case.sign_det(0, 1, 0, two, case.buffer(two, 6))
    limit_param(case, second, "rlimit", 0xFFFF)

    # and RESTART_LIMIT does not stop a KEYGEN
    case.keygen_limit = KEYGEN_LIMIT_RESET
    case.model.restart_limit = 1
    keygen = case.keygen(0, 1, 1, 3, seed=find_seed(case, 3, 3, 12))
    limit_param(case, keygen, "klimit", KEYGEN_LIMIT_RESET)
    limit_param(case, keygen, "rlimit", 1)
    case.model.restart_limit = 0xFFFF
    limit_param(case, case.sign_det(0, 1, 1, msg, msg_addr), "rlimit", 0xFFFF)


def invalid_descriptors(case):
    msg, msg_addr = case.message()
    max_logn = CFG["max_logn"]
    slots = CFG["key_slots"]
    case.load_key(0, 0, 0, 2)
    case.load_key(0, 0, 1, 3)
    rules = [dict(logn=logn) for logn in (0, 1, max_logn + 1, 15, 0xFF)]
    rules += [dict(slot=slots), dict(slot=0xFF), dict(half=2), dict(half=0xFF), dict(logn=max_logn, half=1)]
    rules += [dict(key_offset=8), dict(key_offset=1), dict(export_offset=4), dict(export_offset=8)]
    for number, rule in enumerate(rules):
        fields = {"logn": 2, "slot": 0, "half": 0}
        fields.update({name: rule[name] for name in ("logn", "slot", "half") if name in rule})
        case.keygen(number % 4, fields["slot"], fields["half"], fields["logn"], trng=number % 2 == 0,
                    key_offset=rule.get("key_offset", 0), export_offset=rule.get("export_offset", 0))
    # neither region was named
    case.sign_det(0, 0, 0, msg, msg_addr)
    case.sign_det(0, 0, 1, msg, msg_addr)


def slots(case):
    msg, msg_addr = case.message()
    max_logn = CFG["max_logn"]
    last = CFG["key_slots"] - 1

    # a KEYGEN at MAX_LOGN names both regions of its slot, and the limit of one candidate ends it early
    case.load_key(0, last, 0, 2)
    case.load_key(0, last, 1, 3)
    case.sign_det(0, last, 0, msg, msg_addr)
    case.sign_det(0, last, 1, msg, msg_addr)
    case.keygen_limit = 1
    keygen = case.keygen(0, last, 0, max_logn,
                         seed=find_seed(case, max_logn, 1, 1, limit=1, reasons=("range", "parity", "norm")))
    limit_param(case, keygen, "klimit", 1)
    case.keygen_limit = KEYGEN_LIMIT_RESET
    case.sign_det(0, last, 0, msg, msg_addr)
    case.sign_det(0, last, 1, msg, msg_addr)

    # half 1 at MAX_LOGN is refused and names no region
    case.load_key(0, 0, 1, 2)
    keygen = case.keygen(0, 0, 1, max_logn)
    limit_param(case, keygen, "klimit", KEYGEN_LIMIT_RESET)
    case.sign_det(0, 0, 1, msg, msg_addr)

    # a SIGN_DET posted on the region while the KEYGEN runs waits and signs with the new key
    case.load_key(0, 0, 0, 2)
    keygen = case.keygen(0, 0, 0, 3, seed=find_seed(case, 3, 2, 12))
    case.param("queued_%d" % case.sign_det(1, 0, 0, msg, msg_addr), keygen)
    case.sign_det(0, 0, 0, msg, msg_addr)


def beside_verify(case):
    # the VERIFY targets are stated at logn 9 and 10
    if CFG["max_logn"] != 10:
        raise SystemExit("keygen_beside_verify needs MAX_LOGN 10")
    sets = [verify_set(case, logn, "v%d" % logn) for logn in (9, 10)]
    msg, msg_addr = case.message()
    case.param("keygen", case.keygen(0, 0, 0, 3, seed=find_seed(case, 3, 8, 20)))
    case.param("first", case.jobs)
    for number in range(24):
        verify_job(case, 1, *sets[number % 2])
    case.param("end", case.jobs)
    case.sign_det(0, 0, 0, msg, msg_addr)
    for logn, target in VERIFY_TARGET.items():
        case.param("target_%d" % logn, target)


def expansion_fail(case):
    # the testbench forces a leaf of the expansion out of range, so the generated key fails its checks and the
    # job ends INVALID with the model's count of rejected candidates and nothing written
    msg, msg_addr = case.message()
    case.load_key(0, 0, 0, 2)
    seed = find_seed(case, 2, 1, 8)
    rejected = keygen_model.generate(2, seed).rejected
    case.param("force", case.keygen(0, 0, 0, 2, seed=seed, forced=rejected))
    case.sign_det(0, 0, 0, msg, msg_addr)


def build_keys(case):
    # one memory seed a logn, the same key and h on every build
    for logn, half in ((2, 0), (3, 1)):
        keygen = case.keygen(0, 0, half, logn, seed=find_seed(case, logn, 1, 12))
        case.lines.append("S %x keygen_logn%d" % (keygen, logn))


def large(case, logn):
    msg, msg_addr = case.message()
    keygen = case.keygen(0, 0, 0, logn, seed=find_seed(case, logn, 0, 3))
    case.sign_det(0, 0, 0, msg, msg_addr)
    load_exported(case, 0, keygen, 1, 0)
    case.sign_det(0, 1, 0, msg, msg_addr)


TESTS = {
    "keygen_memory_seed": memory_seed,
    "keygen_trng_seed": trng_seed,
    "keygen_abort": aborts,
    "keygen_zeroize_during_solve": zeroize_during_solve,
    "keygen_slave_errors": slave_errors,
    "keygen_bus_timeout": bus_timeout,
    "keygen_limit": limits,
    "keygen_invalid_descriptors": invalid_descriptors,
    "keygen_slots": slots,
    "keygen_beside_verify": beside_verify,
    "keygen_expansion_fail": expansion_fail,
    "keygen_build": build_keys,
    "keygen_logn9": functools.partial(large, logn=9),
    "keygen_logn10": functools.partial(large, logn=10),
}
