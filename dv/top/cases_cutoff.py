import functools

from cases_keygen import find_seed
from gen_cases import (ABORTED, FLAG_UNDEFINED, KEYGEN_EXPORT, KEYGEN_MEMORY_SEED, OK, OP_KEYGEN, Case,
                       keygen_model, padded_len)

# anchors of a cut point, as cutoff_tests.svh resolves them on the reference run: the KEYGEN's last descriptor
# beat, the first cycle of a phase of rf_kgen (1 to 8), or the first cycle of the hand-over of its entry
ANCHOR_DESCRIPTOR = 0
ANCHOR_SEED = 1
ANCHOR_SAMPLE = 2
ANCHOR_CHECK = 3
ANCHOR_SOLVE = 4
ANCHOR_EXPAND = 5
ANCHOR_OUT_H = 6
ANCHOR_OUT_IMAGE = 7
ANCHOR_FINISH = 8
ANCHOR_HANDOVER = 9

# deltas may point before their anchor, so they are written with this bias
DELTA_BIAS = 1 << 24

KEYGEN_QUEUE = 2
ZEROIZE_QUEUE = 3


def cut_keygen(case, slot, half, logn, seed):
    # either outcome is accepted by the case; the testbench requires one of them from the landing cycle
    n = 1 << logn
    pk_len = padded_len(2 * n)
    key_addr = case.buffer(case.pattern(pk_len))
    export_addr = case.buffer(case.pattern(8 * n))
    msg_addr = case.buffer(seed, case.rng.randrange(16))
    done, out = case.model.keygen(slot, half, logn, seed, True, max(case.keygen_limit, 1))
    if done.status != OK:
        raise RuntimeError("the model gives no key for the cut-off seed")
    expect = [(key_addr, out[:2 * n] + bytes(pk_len - 2 * n)), (export_addr, out[2 * n:])]
    return case.job(KEYGEN_QUEUE, OP_KEYGEN, ABORTED, logn=logn, slot=slot, half=half, msg_addr=msg_addr,
                    key_addr=key_addr, alt=OK, restarts=done.restarts, flags=FLAG_UNDEFINED,
                    reads=[(msg_addr, keygen_model.SEED_BYTES)], writes=[(key_addr, pk_len), (export_addr, 8 * n)],
                    desc_flags=KEYGEN_MEMORY_SEED | KEYGEN_EXPORT, export_addr=export_addr, expect=expect)


def cut_points(case, logn, points, slot=0, half=0, exact=False):
    # a reference KEYGEN, then one cut KEYGEN per point; each is followed by a ZEROIZE of its region and a
    # SIGN_DET that finds the region empty
    # one seed a logn for every cut-off test, so their timelines agree
    seed = find_seed(Case("keygen_cutoff", 1), logn, 0, 0)
    case.param("points", len(points))
    case.param("exact", int(exact))
    case.param("reference", case.keygen(KEYGEN_QUEUE, slot, half, logn, seed=seed))
    case.zeroize(ZEROIZE_QUEUE, slot, half)
    case.sign_det(ZEROIZE_QUEUE, slot, half)
    for number, (anchor, delta) in enumerate(points):
        case.param("point_%d" % number, cut_keygen(case, slot, half, logn, seed))
        case.param("anchor_%d" % number, anchor)
        case.param("delta_%d" % number, delta + DELTA_BIAS)
        case.zeroize(ZEROIZE_QUEUE, slot, half)
        case.sign_det(ZEROIZE_QUEUE, slot, half)


# the cut-off of the lift step on the 4-1-4-9 build, 8,527 cycles after the KEYGEN's last descriptor beat
LIFT_OFFSET = 8527

# one point in each phase, the solve at several steps, the cycles of the lift cut-off counted from the start of
# the solve (2,617 on the 4-1-4-9 build) with their neighbours, and the cycles next to the hand-over
LIFT_IN_SOLVE = 2617
CI_POINTS = ((ANCHOR_DESCRIPTOR, 20), (ANCHOR_SEED, 10), (ANCHOR_SAMPLE, 2000), (ANCHOR_CHECK, 100),
             (ANCHOR_SOLVE, 300), (ANCHOR_SOLVE, 1500), (ANCHOR_SOLVE, 2497), (ANCHOR_SOLVE, LIFT_IN_SOLVE - 4),
             (ANCHOR_SOLVE, LIFT_IN_SOLVE - 3), (ANCHOR_SOLVE, LIFT_IN_SOLVE),
             (ANCHOR_SOLVE, LIFT_IN_SOLVE + 1), (ANCHOR_SOLVE, LIFT_IN_SOLVE + 2), (ANCHOR_SOLVE, 6000),
             (ANCHOR_EXPAND, 1000), (ANCHOR_OUT_H, 20), (ANCHOR_OUT_IMAGE, 10), (ANCHOR_HANDOVER, -8),
             (ANCHOR_HANDOVER, 0), (ANCHOR_HANDOVER, 40))

# every cycle from 40 before the hand-over to the cycle after it
HANDOVER_POINTS = tuple((ANCHOR_HANDOVER, delta) for delta in range(-40, 2))

TESTS = {
    "keygen_cutoff_sweep": functools.partial(cut_points, logn=2, points=()),
    "keygen_cutoff_lift": functools.partial(cut_points, logn=2, points=((ANCHOR_DESCRIPTOR, LIFT_OFFSET),),
                                            exact=True),
    "keygen_cutoff_points": functools.partial(cut_points, logn=2, points=CI_POINTS),
    "keygen_cutoff_handover": functools.partial(cut_points, logn=2, points=HANDOVER_POINTS),
}

# make sweep-cutoff writes its own cases of this test
FULL_TESTS = ("keygen_cutoff_sweep",)
