import functools

from gen_cases import CFG, engine


# stated lengths in cycles of the F wipe after a job, from the hand-over of the entry to the first cycle in
# which context F is free, and from the rise of rst_n to WIPE_DONE

def f_wipe_cycles():
    return (1 << CFG["max_logn"]) + 18


def reset_wipe_cycles():
    return (2 << CFG["max_logn"]) + 6


# each F job is followed by the check of the stores once the context is idle again, and each of
# them once more with a ZEROIZE of its region posted as its entry is written

def wipe_after_jobs(case, degrees):
    case.param("f_wipe", f_wipe_cycles())
    for logn, slot, half in degrees:
        # a build with one key slot takes the second key into the other half of slot 0
        slot = min(slot, CFG["key_slots"] - 1)
        msg, msg_addr = case.message()
        case.param("check_%d" % case.load_key(0, slot, half, logn), 1)
        case.param("check_%d" % case.sign_det(0, slot, half, msg, msg_addr), 1)
        case.param("check_%d" % case.sign(0, slot, half), 1)

        for kind in ("load_key", "sign_det", "sign"):
            if kind == "load_key":
                victim = case.load_key(0, slot, half, logn)
            elif kind == "sign_det":
                victim = case.sign_det(0, slot, half, msg, msg_addr)
            else:
                victim = case.sign(0, slot, half)
            case.param("zeroize_%d" % victim, case.zeroize(1, slot, half))
            if kind != "sign":
                case.load_key(0, slot, half, logn)

        # back to back in one queue, each against the model
        case.load_key(0, slot, half, logn)
        first = case.sign(0, slot, half)
        case.sign(0, slot, half)
        case.param("pair_%d" % first, 1)
        first = case.sign_det(0, slot, half, msg, msg_addr)
        case.sign_det(0, slot, half)
        case.param("pair_%d" % first, 1)

def trng_words(case):
    return len([line for line in case.lines if line.startswith("T ")])


def reset_wipe(case, degree):
    case.param("reset_wipe", reset_wipe_cycles())
    logn, slot, half = degree
    h = case.public_key(logn)
    msg, msg_addr = case.message()
    case.load_key(0, slot, half, logn)
    case.sign_det(0, slot, half, msg, msg_addr)

    for cut in ("sampling_cut", "wipe_cut"):
        # the VERIFY leaves its words in the upper quarters of the V partition
        verify_msg = bytes(case.rng.getrandbits(8) for _ in range(64))
        case.verify(1, logn, h, verify_msg, case.model_signature(logn, verify_msg))
        case.param("trng_%d" % case.jobs, trng_words(case))
        case.param("%s_%d" % (cut, case.sign(0, slot, half, msg, msg_addr)), 1)

        # every region is empty after the reset
        case.model = engine.Engine(CFG)
        case.load_key(0, slot, half, logn)
        case.param("trng_%d" % case.jobs, trng_words(case))
        case.sign(0, slot, half)


TESTS = {
    "wipe_after_jobs": functools.partial(wipe_after_jobs, degrees=((3, 0, 0), (2, 1, 1))),
    "wipe_after_jobs_logn9": functools.partial(wipe_after_jobs, degrees=((9, 1, 0),)),
    "reset_wipe": functools.partial(reset_wipe, degree=(3, 0, 0)),
    "reset_wipe_logn9": functools.partial(reset_wipe, degree=(9, 1, 0)),
}
