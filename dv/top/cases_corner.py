import gen_cases
from gen_cases import (ABORTED, CFG, DMA_ERROR, FLAG_UNDEFINED, FLAG_ZERO_TAG, INVALID, OK, OP_LOAD_KEY, OP_SIGN,
                       OP_SIGN_DET, OP_VERIFY, OP_ZEROIZE, TRNG_WORDS, consts, engine, padded_len, restart_message)
from rfmodel import fpmath

VERIFY_TARGET = {9: 9000, 10: 18000}


def probe_engine(case):
    probe = engine.Engine(CFG)
    probe.regions = dict(case.model.regions)
    return probe


def restart_trng(case, slot, half, msg):
    # TRNG words whose SIGN needs at least one norm restart
    probe = probe_engine(case)
    for _ in range(4000):
        words = [case.rng.getrandbits(64) for _ in range(TRNG_WORDS)]
        stream = b"".join(word.to_bytes(8, "little") for word in words)
        done, _ = probe.sign_trng(slot, half, msg, stream)
        if done.status == OK and done.restarts >= 1:
            return words, stream
    raise RuntimeError("no TRNG block with a restart")


def sign_with_words(case, queue, slot, half, msg, msg_addr, words, stream):
    for word in words:
        case.lines.append("T %016x" % word)
    done, sig = case.model.sign_trng(slot, half, msg, stream)
    return case._sign_job(queue, OP_SIGN, slot, half, done, sig, msg, msg_addr)


def verify_job(case, queue, logn, pk_addr, msg, msg_addr, sig, sig_addr, h):
    # a VERIFY on buffers that several jobs share
    status = case.model.verify(logn, h, msg, sig)[0].status
    return case.job(queue, OP_VERIFY, status, logn=logn, msg_addr=msg_addr, msg_len=len(msg), key_addr=pk_addr,
                     sig_addr=sig_addr, sig_len=len(sig),
                     reads=[(msg_addr, len(msg)), (pk_addr, 2 << logn), (sig_addr, len(sig))])


def verify_set(case, logn, label):
    h = case.public_key(logn, label)
    msg = bytes(case.rng.getrandbits(8) for _ in range(48))
    sig = case.model_signature(logn, msg, label)
    pk_addr = case.buffer(engine.encode_coefs(h, signed=False))
    msg_addr = case.buffer(msg, 3)
    sig_addr = case.buffer(sig)
    return logn, pk_addr, msg, msg_addr, sig, sig_addr, h


def restart_during_verify(case):
    case.load_key(0, 0, 0, 2)
    case.load_key(0, 1, 0, 3)
    case.param("serial", case.jobs)
    vset = verify_set(case, 10, "v")
    pairs = []
    msg = restart_message(case, 0, 0, 1)
    pairs.append((verify_job(case, 1, *vset), case.sign_det(0, 0, 0, msg, case.buffer(msg, 6))))
    msg = restart_message(case, 1, 0, 2)
    pairs.append((verify_job(case, 1, *vset), case.sign_det(0, 1, 0, msg, case.buffer(msg, 11))))
    msg = bytes(case.rng.getrandbits(8) for _ in range(48))
    words, stream = restart_trng(case, 0, 0, msg)
    pairs.append((verify_job(case, 1, *vset), sign_with_words(case, 0, 0, 0, msg, case.buffer(msg, 1), words,
                                                               stream)))
    for number, (verify, sign) in enumerate(pairs):
        case.param("verify_%d" % number, verify)
        case.param("sign_%d" % number, sign)
    case.param("pairs", len(pairs))


def leaf_key_checks(key, logn):
    # the key must pass the first two checks and fail only on its leaves
    k = engine.Key(logn, *key)
    p = consts.params(logn)
    assert all(v != 0 for v in k.f_ntt)
    assert all((a * b - c * d) % consts.Q == 0 for a, b, c, d in zip(k.f_ntt, k.G_ntt, k.g_ntt, k.F_ntt))
    leaves = fpmath.tree_leaves(k.tree, logn)
    assert any(fpmath.mul(leaf, p.sigma_min) > 1.0 or fpmath.mul(leaf, p.sigma_max) < 1.0 for leaf in leaves)


def leaf_out_of_range(case):
    # a key scaled by 2 keeps f G - g F = 0 mod q but moves every leaf above
    # its range, and f = 1, G = q puts leaves on both sides
    for logn in (2, 3):
        n = 1 << logn
        f, g, F, G = case.key(logn, "a")
        scaled = tuple([2 * x for x in poly] for poly in (f, g, F, G))
        skewed = ([1] + [0] * (n - 1), [0] * n, [0] * n, [consts.Q] + [0] * (n - 1))
        for key in (scaled, skewed):
            leaf_key_checks(key, logn)
            case.load_key(0, 0, 0, logn, key=key)
            case.sign_det(0, 0, 0)
        case.load_key(0, 0, 0, logn, key=(f, g, F, G))
        case.sign_det(0, 0, 0)


def fetch_and_completion_errors(case):
    case.param("timeout", 0xC8)
    case.load_key(0, 0, 0, 2)
    case.param("serial", case.jobs)
    # slave errors on descriptor fetches, each followed by a clean job in its queue
    msg, msg_addr = case.message()
    sig_addr, sig_len = case.sig_buffer(2)
    case.param("fetch_slverr", case.job(0, OP_SIGN_DET, DMA_ERROR, slot=0, msg_addr=msg_addr, msg_len=len(msg),
                                        sig_addr=sig_addr, sig_len=sig_len, flags=FLAG_ZERO_TAG))
    case.sign_det(0, 0, 0)
    vset = verify_set(case, 2, "a")
    case.param("fetch_decerr", case.job(1, OP_VERIFY, DMA_ERROR, logn=2, msg_addr=vset[3], msg_len=48,
                                        key_addr=vset[1], sig_addr=vset[5], sig_len=len(vset[4]),
                                        flags=FLAG_ZERO_TAG))
    verify_job(case, 1, *vset)
    case.param("clean", case.jobs)
    # a completion write error stops the ring until reset
    case.param("cpl_error", case.zeroize(2, 1, 0))
    case.param("cpl_behind", case.zeroize(3, 1, 1))
    # descriptor fetches that hang on AR and on R
    case.param("fetch_hang_ar", case.zeroize(0, 0, 1))
    case.param("fetch_hang_r", case.zeroize(1, 0, 1))
    case.param("end", case.jobs)


def lite_read_write_together(case):
    # each round of accesses meets a LOAD_KEY, a SIGN_DET and a ZEROIZE in flight, at a later point
    delays = (0, 700, 1800, 3000)
    if case.seed != 1:
        # other seeds move the later rounds, round 0 keeps its accesses at the start
        delays = (0,) + tuple(sorted(case.rng.randrange(0, 4000) for _ in range(3)))
    for number, delay in enumerate(delays):
        case.param("round_%d" % number, case.jobs)
        case.param("delay_%d" % number, delay)
        case.load_key(0, 0, 0, 2)
        case.sign_det(0, 0, 0)
        case.zeroize(1, 1, 0)
    case.param("rounds", 4)
    case.param("after", case.jobs)
    case.sign_det(0, 0, 0)


def load_key_queued_sign(case):
    # the SIGN runs with the old key, the new key, or finds the region invalid
    case.load_key(0, 0, 0, 2, label="a")
    case.param("serial", case.jobs)
    plan = ((OP_SIGN_DET, 0, 1, 3, "b"), (OP_SIGN_DET, 1, 0, 2, "a"), (OP_SIGN, 2, 3, 3, "b"),
            (OP_SIGN_DET, 3, 2, 2, "c"))
    for number, (opcode, sign_queue, load_queue, logn, label) in enumerate(plan):
        msg, msg_addr = case.message(48)
        sig_len = padded_len(engine.SALT_BYTES + 2 * 8)
        sig_addr = case.alloc(sig_len)
        case.preload(sig_addr, bytes(case.rng.getrandbits(8) for _ in range(sig_len)))
        trng = case.trng_block() if opcode == OP_SIGN else None
        old = probe_engine(case)
        old_done, old_sig = old.sign_trng(0, 0, msg, trng) if trng else old.sign_det(0, 0, msg)
        f, g, F, G = case.key(logn, label)
        new = engine.Engine(CFG)
        new.load_key(0, 0, logn, f, g, F, G)
        new_done, new_sig = new.sign_trng(0, 0, msg, trng) if trng else new.sign_det(0, 0, msg)
        assert old_done.status == OK and new_done.status == OK
        sign = case.job(sign_queue, opcode, OK, slot=0, half=0, msg_addr=msg_addr, msg_len=len(msg),
                        sig_addr=sig_addr, sig_len=sig_len, alt=INVALID, restarts=old_done.restarts,
                        out=old_sig + bytes(padded_len(len(old_sig)) - len(old_sig)), reads=[(msg_addr, len(msg))],
                        writes=[(sig_addr, sig_len)], key_logn=old.regions[(0, 0)].logn)
        case.alternate(sign, new_done.restarts, new_sig, padded_len(len(new_sig)))
        case.load_key(load_queue, 0, 0, logn, label=label)
        case.param("sign_%d" % number, sign)
    case.param("rounds", len(plan))
    case.param("trng_words", TRNG_WORDS)


def dispatch_backlog(case, per_queue):
    logn, pk_addr, msg, msg_addr, sig, sig_addr, h = verify_set(case, 2, "a")
    bad = bytearray(sig)
    bad[5] ^= 1
    bad_addr = case.buffer(bytes(bad))
    for queue in range(4):
        for number in range(per_queue):
            if number % 3 == 2:
                verify_job(case, queue, logn, pk_addr, msg, msg_addr, bytes(bad), bad_addr, h)
            else:
                verify_job(case, queue, logn, pk_addr, msg, msg_addr, sig, sig_addr, h)
    case.param("per_queue", per_queue)


def weighted_dispatch(case):
    # weights 4, 3, 2 and 1 for queues 0 to 3
    case.param("weights", 0x01020304)
    dispatch_backlog(case, 20)


def strict_dispatch(case):
    dispatch_backlog(case, 10)


def reset_first_cycle(case):
    case.load_key(0, 0, 0, 2)
    case.load_key(0, 1, 0, 3)
    case.param("serial", case.jobs)
    h = case.public_key(3)
    msg = bytes(case.rng.getrandbits(8) for _ in range(200))
    # in flight at each reset, expectations dropped
    for phase in range(3):
        case.param("traffic_%d" % phase, case.jobs)
        case.sign(0, 1, 0)
        case.verify(1, 3, h, msg, case.model_signature(3, msg))
        case.load_key(2, 0, 1, 3, label="b")
        case.param("resume_%d" % phase, case.jobs)
        case.model = engine.Engine(CFG)
        case.load_key(0, 0, 0, 2)
        case.load_key(0, 1, 0, 3)
        case.sign_det(0, 0, 0)
    case.param("trng_final", len([line for line in case.lines if line.startswith("T ")]))
    case.sign(0, 0, 0)
    case.param("end", case.jobs)


def max_logn_half_one(case):
    top = CFG["max_logn"]
    case.load_key(0, 0, 0, top)
    case.param("serial", case.jobs)
    case.sign(0, 0, 1)
    case.sign_det(0, 0, 1)
    case.zeroize(0, 0, 1)
    case.load_key(0, 0, 1, top)
    case.sign_det(0, 0, 0)
    case.zeroize(0, 0, 0)
    case.sign_det(0, 0, 0)
    case.sign_det(0, 0, 1)


def verify_during_f_jobs(case):
    if CFG["max_logn"] != 10:
        raise SystemExit("verify_during_f_jobs needs MAX_LOGN 10")
    sets = [verify_set(case, logn, "v%d" % logn) for logn in (9, 10)]
    case.param("load", case.load_key(0, 0, 0, 10))
    first = case.jobs
    for number in range(64):
        verify_job(case, 1, *sets[number % 2])
    case.param("sign", case.sign(0, 0, 0))
    for number in range(32):
        verify_job(case, 1, *sets[number % 2])
    case.param("verify_load", first)
    case.param("verify_sign", case.jobs - 32)
    case.param("verify_end", case.jobs)
    for logn, target in VERIFY_TARGET.items():
        case.param("target_%d" % logn, target)


def const_table_bounds(case):
    # window words past the NTT tables of the build read zero and discard writes, the twiddles stay whole
    entries = 1 << CFG["max_logn"]
    rows_end = consts.CW_ROW + consts.CW_ROW_STRIDE * (CFG["max_logn"] - consts.MIN_LOGN + 1)
    gaps = [(rows_end, consts.CW_NTT_TW - 1), (consts.CW_NTT_TW + entries, consts.CW_NTT_ITW - 1),
            (consts.CW_NTT_ITW + entries, consts.CW_FFT_TW - 1)]
    gaps = [(first, last) for first, last in gaps if first <= last]
    words = set()
    for first, last in gaps:
        words.update((first, last))
        words.update(case.rng.randint(first, last) for _ in range(6))
    words.update(word for word in (1024, 1100, 1535, 2048, 2300, 2559, 2560)
                 if any(first <= word <= last for first, last in gaps))
    for number, word in enumerate(sorted(words)):
        case.param("outside_%d" % number, word)
    case.param("outside", len(words))
    image = consts.image(CFG)
    tables = [consts.CW_NTT_TW + k for k in range(entries)] + [consts.CW_NTT_ITW + k for k in range(entries)]
    for number, word in enumerate(tables + [consts.CW_FFT_TW]):
        case.param("table_%d" % number, word)
        case.param("table_value_%d" % number, image[word])
    case.param("tables", len(tables) + 1)
    # every twiddle of the largest degree in use afterwards
    logn = CFG["max_logn"]
    h = case.public_key(logn)
    msg = bytes(case.rng.getrandbits(8) for _ in range(48))
    sig = case.model_signature(logn, msg)
    case.verify(1, logn, h, msg, sig)
    tampered = bytearray(sig)
    tampered[-1] ^= 0x01
    case.verify(1, logn, h, msg, bytes(tampered))


SHAPE_LENGTHS = (0, 1, 15, 16, 17, 300)


def message_shapes(case):
    # every offset within a block for both contexts, each length class at least twice
    case.load_key(0, 0, 0, 2)
    h = case.public_key(2)
    for offset in range(16):
        length = SHAPE_LENGTHS[offset % len(SHAPE_LENGTHS)]
        msg, msg_addr = case.message(length, offset)
        case.sign_det(0, 0, 0, msg, msg_addr)
        length = SHAPE_LENGTHS[(offset + 3) % len(SHAPE_LENGTHS)]
        msg, msg_addr = case.message(length, offset)
        case.verify(1, 2, h, msg, case.model_signature(2, msg), msg_addr=msg_addr)


def sign_limit(case):
    # a SIGN whose TRNG salt needs a norm restart, at limits 1 and 0 and then with no limit
    case.load_key(0, 0, 0, 2)
    msg, msg_addr = case.message()
    for limit in (1, 0, 0xFFFF):
        words, stream = restart_trng(case, 0, 0, msg)
        case.model.restart_limit = limit
        case.param("limit_%d" % sign_with_words(case, 0, 0, 0, msg, msg_addr, words, stream), limit)
    case.param("signs", 3)


def zeroize_every_degree(case):
    # a ZEROIZE of a region holding a key of each degree the build allows
    for logn in range(2, min(CFG["max_logn"], 8) + 1):
        case.load_key(0, 1 % CFG["key_slots"], 0, logn)
        case.zeroize(0, 1 % CFG["key_slots"], 0)


# buffers of a read slave error, as the testbench numbers them
ERROR_MESSAGE = 0
ERROR_KEY = 1
ERROR_SIGNATURE = 2
SLVERR = 2
DECERR = 3


def read_slave_errors(case):
    # a slave error on the key read of a LOAD_KEY, the message read of a SIGN and a SIGN_DET and each read of a
    # VERIFY, every one followed by a clean job of its kind
    def failed(ident, buffer, resp):
        case.param("error_%d" % ident, buffer << 4 | resp)

    key_addr = case.buffer(engine.key_image(*case.key(2, "a")))
    failed(case.job(0, OP_LOAD_KEY, DMA_ERROR, logn=2, key_addr=key_addr, reads=[(key_addr, 8 << 2)]), ERROR_KEY,
           SLVERR)
    case.load_key(0, 0, 0, 2)
    for opcode, resp in ((OP_SIGN, SLVERR), (OP_SIGN_DET, DECERR)):
        msg, msg_addr = case.message()
        sig_addr, sig_len = case.sig_buffer(2)
        if opcode == OP_SIGN:
            case.trng_block()
        ident = case.job(0, opcode, DMA_ERROR, msg_addr=msg_addr, msg_len=len(msg), sig_addr=sig_addr,
                         sig_len=sig_len, flags=FLAG_UNDEFINED, reads=[(msg_addr, len(msg))],
                         writes=[(sig_addr, sig_len)], key_logn=2)
        failed(ident, ERROR_MESSAGE, resp)
        case.sign_det(0, 0, 0)
    h = case.public_key(2)
    msg = bytes(case.rng.getrandbits(8) for _ in range(48))
    sig = case.model_signature(2, msg)
    for buffer, resp in ((ERROR_MESSAGE, SLVERR), (ERROR_KEY, DECERR), (ERROR_SIGNATURE, SLVERR)):
        failed(case.verify(1, 2, h, msg, sig, status=DMA_ERROR), buffer, resp)
        case.verify(1, 2, h, msg, sig)
    case.sign(0, 0, 0)
    case.param("signs", 2)


TESTS = {
    "restart_during_verify": restart_during_verify,
    "leaf_out_of_range": leaf_out_of_range,
    "fetch_and_completion_errors": fetch_and_completion_errors,
    "lite_read_write_together": lite_read_write_together,
    "load_key_queued_sign": load_key_queued_sign,
    "weighted_dispatch": weighted_dispatch,
    "strict_dispatch": strict_dispatch,
    "reset_first_cycle": reset_first_cycle,
    "max_logn_half_one": max_logn_half_one,
    "const_table_bounds": const_table_bounds,
    "verify_during_f_jobs": verify_during_f_jobs,
    "message_shapes": message_shapes,
    "sign_limit": sign_limit,
    "zeroize_every_degree": zeroize_every_degree,
    "read_slave_errors": read_slave_errors,
}
