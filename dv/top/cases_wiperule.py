import functools

from gen_cases import ABORTED, CFG, FLAG_UNDEFINED, OP_SIGN

# abort landings in cycles after the F context hands over the entry, at once and about halfway into the wipe
EARLY = 0
TIMEOUT = 200


def trng_position(case):
    return sum(1 for line in case.lines if line.startswith("T "))


def sign(case, queue, slot, half, msg=None, msg_addr=None):
    position = trng_position(case)
    ident = case.sign(queue, slot, half, msg, msg_addr)
    case.param("trng_%d" % ident, position)
    return ident


# each F job ends normally, an abort of it lands in its wipe, and a SIGN_DET follows on the same key

def abort_during_f_wipe(case, degree):
    logn, slot, half = degree
    case.load_key(0, slot, half, logn)
    msg, msg_addr = case.message()
    for delay in (EARLY, 1 << (CFG["max_logn"] - 1)):
        for kind in ("load_key", "sign_det", "sign"):
            if kind == "load_key":
                victim = case.load_key(0, slot, half, logn)
            elif kind == "sign_det":
                victim = case.sign_det(0, slot, half, msg, msg_addr)
            else:
                victim = sign(case, 0, slot, half)
            case.param("abort_%d" % victim, delay)
            case.sign_det(0, slot, half, msg, msg_addr)


# STATUS read back to back from the entry of each F job to the end of its wipe, then through the fault wipe
# after a completion write of a ZEROIZE times out

def idle_during_wipe(case, degree):
    logn, slot, half = degree
    case.param("watch_%d" % case.load_key(0, slot, half, logn), 1)
    case.param("watch_%d" % case.sign(0, slot, half), 1)
    case.param("watch_%d" % case.sign_det(0, slot, half), 1)
    case.param("timeout", TIMEOUT)
    case.param("fault_idle", case.zeroize(1, 1, 1))


# a SIGN held without TRNG words when the completion write of a ZEROIZE in another queue times out

def fault_during_trng_wait(case, degree):
    logn, slot, half = degree
    case.param("timeout", TIMEOUT)
    case.load_key(0, slot, half, logn)
    msg, msg_addr = case.message()
    sig_addr, sig_len = case.sig_buffer(logn)
    case.param("trng_%d" % case.jobs, trng_position(case))
    case.param("waiting", case.job(0, OP_SIGN, ABORTED, slot=slot, half=half, msg_addr=msg_addr,
                                   msg_len=len(msg), sig_addr=sig_addr, sig_len=sig_len, flags=FLAG_UNDEFINED,
                                   reads=[(msg_addr, len(msg))], writes=[(sig_addr, sig_len)], key_logn=logn))
    case.param("stalled", case.zeroize(1, 1, 1))


TESTS = {
    "abort_during_f_wipe": functools.partial(abort_during_f_wipe, degree=(3, 0, 0)),
    "idle_during_wipe": functools.partial(idle_during_wipe, degree=(3, 0, 0)),
    "fault_during_trng_wait": functools.partial(fault_during_trng_wait, degree=(3, 0, 0)),
}
