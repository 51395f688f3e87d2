import gen_cases
from gen_cases import (ABORTED, CFG, FLAG_UNDEFINED, OK, OP_SIGN, TRNG_WORDS, VERIFY_FAIL, consts,
                       engine, ntru, shifted_signature)


def aborted_sign(case, queue, slot, half, msg, msg_addr):
    # the SIGN takes its 13 words before the abort lands, and they are never reused
    logn = case.model.regions[(slot, half)].logn
    sig_addr, sig_len = case.sig_buffer(logn)
    case.trng_block()
    return case.job(queue, OP_SIGN, ABORTED, slot=slot, half=half, msg_addr=msg_addr, msg_len=len(msg),
                    sig_addr=sig_addr, sig_len=sig_len, flags=FLAG_UNDEFINED, reads=[(msg_addr, len(msg))],
                    writes=[(sig_addr, sig_len)], key_logn=logn)


def own_copy(case, msg):
    # the testbench counts message beats by buffer, so jobs posted together never share one
    return case.buffer(msg, case.rng.randrange(16))


# a SIGN, and a SIGN aborted in ffSampling, each followed at once by a SIGN_DET of the same message on the
# same key

def tape_flush_between_jobs(case):
    for logn, half in ((2, 0), (3, 1)):
        case.load_key(0, 0, half, logn)
        msg = bytes(case.rng.getrandbits(8) for _ in range(48))
        name = "flush_logn%d" % logn
        case.sign_det(0, 0, half, msg, own_copy(case, msg), compare=name)

        first = case.sign(0, 0, half, msg, own_copy(case, msg))
        case.param("pair_%d" % first, 1)
        case.sign_det(0, 0, half, msg, own_copy(case, msg), compare=name)

        first = aborted_sign(case, 0, 0, half, msg, own_copy(case, msg))
        case.param("abort_%d" % first, 1)
        case.sign_det(0, 0, half, msg, own_copy(case, msg), compare=name)


# VERIFY jobs at MAX_LOGN - 1 beside a SIGN at MAX_LOGN, with signatures on both sides of the lower bound

def bound_crossing(case, logn, msg, sig):
    # add f a to s2 for a = k, which moves s1 by -g k, and take the last k under the bound and the first above
    f, _, _, _ = case.key(logn, "v")
    h = case.public_key(logn, "v")
    n = 1 << logn
    s2 = engine.decode_coefs(sig[engine.SALT_BYTES:])
    bound = consts.params(logn).bound
    under = sig, gen_cases.norm_of(h, msg, sig, logn)
    for scale in range(1, 400):
        a = [scale] + [0] * (n - 1)
        moved = [x + y for x, y in zip(s2, ntru.poly_mul(f, a))]
        if any(abs(x) > (consts.Q - 1) // 2 for x in moved):
            break
        candidate = sig[:engine.SALT_BYTES] + engine.encode_coefs(moved)
        norm = gen_cases.norm_of(h, msg, candidate, logn)
        if norm > bound:
            return under, (candidate, norm)
        under = candidate, norm
    raise RuntimeError("no pair of signatures across the logn %d bound" % logn)


def verify_bound_between_degrees(case):
    top = CFG["max_logn"]
    below = top - 1
    case.load_key(0, 0, 0, top)
    case.load_key(0, 1, 0, 2)
    case.param("serial", case.jobs)

    msg = bytes(case.rng.getrandbits(8) for _ in range(48))
    sig = case.model_signature(below, msg, "v")
    (under, norm_under), (over, norm_over) = bound_crossing(case, below, msg, sig)
    if not norm_over <= consts.params(top).bound:
        raise RuntimeError("squared norm %d is above the logn %d bound" % (norm_over, top))
    h = case.public_key(below, "v")

    case.param("sign", case.sign(0, 0, 0))
    case.sign_det(0, 1, 0)
    case.param("verify_first", case.jobs)
    for signature, status in ((sig, OK), (under, OK), (over, VERIFY_FAIL)):
        if case.model.verify(below, h, msg, signature)[0].status != status:
            raise RuntimeError("the model does not give status %d to a crafted signature" % status)
        case.verify(1, below, h, msg, signature)
    case.param("verify_end", case.jobs)
    case.param("norm_under", norm_under)
    case.param("norm_over", norm_over)
    case.param("bound_below", consts.params(below).bound)
    case.param("bound_top", consts.params(top).bound)


# a stream of over-bound VERIFY jobs posted as the last ffSampling pass of a SIGN ends, so that their norm
# passes run across the end of the SIGN and the whole wipe of context F after it

STREAM = 8


def quiet_trng(case, slot, half, msg):
    # words whose SIGN passes the norm check at once, so its ffSampling runs exactly once
    probe = engine.Engine(CFG)
    probe.regions = dict(case.model.regions)
    for _ in range(200):
        words = [case.rng.getrandbits(64) for _ in range(TRNG_WORDS)]
        stream = b"".join(word.to_bytes(8, "little") for word in words)
        done, _ = probe.sign_trng(slot, half, msg, stream)
        if done.status == OK and done.restarts == 0:
            return words, stream
    raise RuntimeError("no TRNG block without a restart")


def quiet_sign(case, half, msg):
    words, stream = quiet_trng(case, 0, half, msg)
    for word in words:
        case.lines.append("T %016x" % word)
    done, sig = case.model.sign_trng(0, half, msg, stream)
    return case._sign_job(0, OP_SIGN, 0, half, done, sig, msg, own_copy(case, msg))


def verify_over_bound_across_sign_end(case):
    for logn, half in ((3, 0), (2, 1)):
        case.load_key(0, 0, half, logn)
        h = case.public_key(logn)
        text = bytes(case.rng.getrandbits(8) for _ in range(48))
        good = case.model_signature(logn, text)
        bound = consts.params(logn).bound
        over, norm = shifted_signature(case, logn, text, good, bound, bound + bound // 16)
        case.param("norm_%d" % logn, norm)

        # the first SIGN and VERIFY are timed alone
        msg = bytes(case.rng.getrandbits(8) for _ in range(48))
        case.param("timing_sign_%d" % quiet_sign(case, half, msg), 1)
        case.param("timing_verify_%d" % case.jobs, 1)
        case.verify(1, logn, h, text, over)

        for _ in range(2):
            case.param("stream_%d" % quiet_sign(case, half, msg), STREAM)
            for _ in range(STREAM):
                case.verify(1, logn, h, text, over)
        case.verify(1, logn, h, text, good)


TESTS = {
    "tape_flush_between_jobs": tape_flush_between_jobs,
    "verify_bound_between_degrees": verify_bound_between_degrees,
    "verify_over_bound_across_sign_end": verify_over_bound_across_sign_end,
}
