import functools


# each F job is followed by the check of the stores once the context is idle again, and each of
# them once more with a ZEROIZE of its region posted as its entry is written

def wipe_after_jobs(case, degrees):
    for logn, slot, half in degrees:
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

TESTS = {
    "wipe_after_jobs": functools.partial(wipe_after_jobs, degrees=((3, 0, 0), (2, 1, 1))),
    "wipe_after_jobs_logn9": functools.partial(wipe_after_jobs, degrees=((9, 1, 0),)),
}
