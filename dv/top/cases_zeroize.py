import functools

from cases_abort import FROM_DISPATCH, FROM_READ_END, aborted_load_key, land
from gen_cases import CFG, INVALID, OK, consts, engine

# where the ZEROIZE lands in the LOAD_KEY, as the testbench checks it
FIRST_WIPE = 0
EXPANSION = 1

LANDINGS = ((0, FROM_DISPATCH, FIRST_WIPE), (200, FROM_READ_END, EXPANSION), (500, FROM_READ_END, EXPANSION),
            (800, FROM_READ_END, EXPANSION))


def cut_load_key(case, ref, slot, half, logn, permille, origin, phase, msg, msg_addr):
    victim = aborted_load_key(case, 0, slot, half, logn, label="b")
    land(case, victim, ref, permille, origin)
    case.param("phase_%d" % victim, phase)
    case.param("zeroize_%d" % victim, case.zeroize(2, slot, half))
    # queued behind the ZEROIZE, then once more on its own
    case.sign_det(2, slot, half, msg, msg_addr)
    case.sign(2, slot, half, msg, msg_addr)
    return victim


def during_load_key(case, degrees):
    for logn, slot, half in degrees:
        ref = case.load_key(0, slot, half, logn)
        msg, msg_addr = case.message()
        case.sign_det(0, slot, half, msg, msg_addr)
        for permille, origin, phase in LANDINGS:
            cut_load_key(case, ref, slot, half, logn, permille, origin, phase, msg, msg_addr)
            case.zeroize(2, slot, half)
            case.load_key(0, slot, half, logn)
            case.sign_det(0, slot, half, msg, msg_addr)

    # a ZEROIZE of another region, dispatched in the first wipe of a LOAD_KEY, stops nothing
    logn, slot, half = degrees[0]
    other_logn, other_slot, other_half = degrees[1]
    msg, msg_addr = case.message()
    case.sign_det(0, other_slot, other_half, msg, msg_addr)
    case.sign_det(0, slot, half, msg, msg_addr)
    load = case.load_key(0, slot, half, logn, label="c")
    case.param("other_%d" % load, case.zeroize(2, other_slot, other_half))
    case.sign_det(0, other_slot, other_half, msg, msg_addr)
    case.sign_det(0, slot, half, msg, msg_addr)

    # a MAX_LOGN LOAD_KEY into half 0 overwrites both regions of the slot, and one cut in its first wipe
    # leaves both empty
    max_logn = CFG["max_logn"]
    ref = case.load_key(0, slot, half, logn)
    case.load_key(0, other_slot, 1, other_logn)
    case.sign_det(0, other_slot, 1, msg, msg_addr)
    victim = aborted_load_key(case, 0, other_slot, 0, max_logn, label="b")
    case.model.regions.pop((other_slot, 1), None)
    land(case, victim, ref, 0, FROM_DISPATCH)
    case.param("phase_%d" % victim, FIRST_WIPE)
    case.param("zeroize_%d" % victim, case.zeroize(2, other_slot, 0))
    case.sign_det(2, other_slot, 0, msg, msg_addr)
    case.sign_det(2, other_slot, 1, msg, msg_addr)
    case.zeroize(2, other_slot, 1)
    case.sign(2, other_slot, 1, msg, msg_addr)


def max_logn_key(case, slot):
    # a ZEROIZE naming half 0 of a resident MAX_LOGN key takes both regions, so half 1 is then empty, not
    # half 1 of a MAX_LOGN key
    max_logn = CFG["max_logn"]
    msg, msg_addr = case.message()
    case.load_key(0, slot, 1, 2)
    case.load_key(0, slot, 0, max_logn)
    case.zeroize(1, slot, 1)
    case.zeroize(1, slot, 0)
    case.zeroize(1, slot, 1)
    case.sign_det(0, slot, 0, msg, msg_addr)
    case.sign_det(0, slot, 1, msg, msg_addr)
    case.load_key(0, slot, 1, 2)
    case.sign_det(0, slot, 1, msg, msg_addr)


def failing_key(case, logn, kind):
    f, g, F, G = case.key(logn, "a")
    if kind == "f_not_invertible":
        # f = x - r for a root r of x^n + 1, so one NTT coefficient of f is zero
        n = 1 << logn
        root = next(r for r in range(consts.Q) if (pow(r, n, consts.Q) + 1) % consts.Q == 0)
        return [-root, 1] + [0] * (n - 2), g, F, G
    if kind == "wrong_F":
        return f, g, [F[0] + 1] + F[1:], G
    # every leaf above its range
    return [2 * x for x in f], [2 * x for x in g], [2 * x for x in F], [2 * x for x in G]


def after_rejected_key(case, plan):
    for logn, slot, half, kind in plan:
        msg, msg_addr = case.message()
        case.load_key(0, slot, half, logn)
        case.sign_det(0, slot, half, msg, msg_addr)
        rejected = case.load_key(0, slot, half, logn, key=failing_key(case, logn, kind))
        if case.model.region_valid(slot, half):
            raise RuntimeError("the model accepts the %s key" % kind)
        case.param("rejected_%d" % rejected, case.zeroize(1, slot, half))
        case.sign_det(0, slot, half, msg, msg_addr)
        case.sign(0, slot, half, msg, msg_addr)

    # a rejected key and a ZEROIZE of an empty region, each alone, for their lengths
    logn, slot, half, kind = plan[0]
    case.param("rejected_alone", case.load_key(0, slot, half, logn, key=failing_key(case, logn, kind)))
    case.param("alone", case.zeroize(1, slot, half))


def during_f_wipe(case, degrees):
    for logn, slot, half in degrees:
        msg, msg_addr = case.message()
        case.load_key(0, slot, half, logn)
        sign = case.sign(0, slot, half, msg, msg_addr)
        case.param("wipe_zeroize_%d" % sign, case.zeroize(1, slot, half))
        case.load_key(2, slot, half, logn, label="b")
        case.sign_det(0, slot, half, msg, msg_addr)


SMALL = ((3, 0, 0), (2, 1, 1))

TESTS = {
    "zeroize_during_load_key": functools.partial(during_load_key, degrees=SMALL),
    "zeroize_max_logn_key": functools.partial(max_logn_key, slot=1),
    "zeroize_after_rejected_key": functools.partial(after_rejected_key,
                                                    plan=((2, 0, 0, "f_not_invertible"), (3, 1, 1, "wrong_F"),
                                                          (3, 0, 1, "leaves_out_of_range"))),
    "zeroize_during_f_wipe": functools.partial(during_f_wipe, degrees=SMALL),
}
