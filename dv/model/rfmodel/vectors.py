import argparse
import os
import random
import struct

from . import consts, engine, ntru

DESCRIPTION = """\
Write hex vector files for the testbenches from the reference model.

Every file is placed in OUT. Byte images have one byte per line as two hex
digits (byte 0 first), ready for $readmemh into a byte array.

  const_words.hex          constant store image, word w on line w, 8 hex digits,
                           unused words zero, 8192 lines
  case<i>_key.hex          LOAD_KEY source image (f, g, F, G as signed 16-bit LE)
  case<i>_pk.hex           public key image (h as unsigned 16-bit LE)
  case<i>_msg.hex          message bytes (an empty file for an empty message)
  case<i>_trng.hex         104 TRNG bytes of the SIGN job (salt, then tape seed)
  case<i>_sign_sig.hex     expected SIGN output, zero padded to 16 bytes
  case<i>_det_sig.hex      expected SIGN_DET output, zero padded to 16 bytes
  case<i>_bad_sig.hex      the SIGN output with s2[0] changed, for VERIFY_FAIL
  case<i>_det_trace.txt    SamplerZ calls of the SIGN_DET job, one per line:
                           center and isigma as binary64 hex, result (or
                           "limit"), trials the call ran
  jobs.txt                 one job per line, in order, fields separated by spaces:
                           case opcode logn slot half msg_len status restarts
                           key_file msg_file sig_file trng_file
                           (opcode and status as the rf_pkg codes, "-" for an
                           unused file; sig_file is the expected output of a
                           SIGN or SIGN_DET and the input of a VERIFY)

Each case loads a key, signs with the TRNG bytes, signs deterministically,
verifies both the good and the altered signature, zeroizes the key and tries a
SIGN_DET on the empty region. Everything is reproducible from --seed.
"""

OP_LOAD_KEY = 1
OP_SIGN = 2
OP_SIGN_DET = 3
OP_VERIFY = 4
OP_ZEROIZE = 5


def write_bytes(path, data):
    with open(path, "w") as out:
        for byte in data:
            out.write("%02x\n" % byte)


def padded(data):
    return data + bytes(-len(data) % 16)


def f64_hex(x):
    return "%016x" % struct.unpack("<Q", struct.pack("<d", x))[0]


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m rfmodel.vectors", description=DESCRIPTION,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--out", required=True, help="output directory, created if missing")
    parser.add_argument("--logn", type=int, nargs="+", default=[2, 3],
                        help="logn of each case, one case per value (default 2 3)")
    parser.add_argument("--seed", type=int, default=1, help="seed of keys, messages and TRNG bytes")
    parser.add_argument("--max-logn", type=int, default=10, choices=(9, 10), help="MAX_LOGN of the build")
    parser.add_argument("--slots", type=int, default=2, help="KEY_SLOTS of the build")
    parser.add_argument("--msg-len", type=int, default=48, help="message length in bytes")
    parser.add_argument("--restart-limit", type=int, default=0xFFFF, help="RESTART_LIMIT register value")
    args = parser.parse_args(argv)

    for logn in args.logn:
        if not consts.MIN_LOGN <= logn <= args.max_logn:
            parser.error("logn %d outside 2 to %d" % (logn, args.max_logn))
    os.makedirs(args.out, exist_ok=True)
    cfg = {"key_slots": args.slots, "max_logn": args.max_logn}
    model = engine.Engine(cfg, restart_limit=args.restart_limit, trace=True)
    rng = random.Random("vectors-%d" % args.seed)

    image = consts.image(cfg)
    with open(os.path.join(args.out, "const_words.hex"), "w") as out:
        for word in range(8192):
            out.write("%08x\n" % image.get(word, 0))

    jobs = []

    def job(case, opcode, logn, slot, half, msg, done, key_file="-", msg_file="-", sig_file="-", trng_file="-"):
        jobs.append("%d %d %d %d %d %d %d %d %s %s %s %s" % (
            case, opcode, logn, slot, half, len(msg), done.status, done.restarts,
            key_file, msg_file, sig_file, trng_file))

    for case, logn in enumerate(args.logn):
        name = lambda item: "case%d_%s" % (case, item)
        path = lambda item: os.path.join(args.out, name(item))
        slot = case % args.slots
        half = 0 if logn == args.max_logn else (case // args.slots) % 2

        f, g, F, G = ntru.keygen(logn, seed="%d-%d" % (args.seed, case))
        msg = bytes(rng.getrandbits(8) for _ in range(args.msg_len))
        trng = bytes(rng.getrandbits(8) for _ in range(engine.TRNG_BYTES))
        write_bytes(path("key.hex"), engine.key_image(f, g, F, G))
        write_bytes(path("msg.hex"), msg)
        write_bytes(path("trng.hex"), trng)

        done, _ = model.load_key(slot, half, logn, f, g, F, G)
        job(case, OP_LOAD_KEY, logn, slot, half, b"", done, key_file=name("key.hex"))
        if done.status != engine.OK:
            continue
        h = model.regions[(slot, half)].h
        write_bytes(path("pk.hex"), engine.encode_coefs(h, signed=False))

        done, sig = model.sign_trng(slot, half, msg, trng)
        write_bytes(path("sign_sig.hex"), padded(sig))
        job(case, OP_SIGN, logn, slot, half, msg, done, msg_file=name("msg.hex"),
            sig_file=name("sign_sig.hex"), trng_file=name("trng.hex"))

        done, det = model.sign_det(slot, half, msg)
        write_bytes(path("det_sig.hex"), padded(det))
        job(case, OP_SIGN_DET, logn, slot, half, msg, done, msg_file=name("msg.hex"), sig_file=name("det_sig.hex"))
        with open(path("det_trace.txt"), "w") as out:
            for center, isigma, result, used in model.last_trace:
                value = "limit" if result is None else str(result)
                out.write("%s %s %s %d\n" % (f64_hex(center), f64_hex(isigma), value, used))

        if sig:
            done, _ = model.verify(logn, h, msg, sig)
            job(case, OP_VERIFY, logn, slot, half, msg, done, key_file=name("pk.hex"),
                msg_file=name("msg.hex"), sig_file=name("sign_sig.hex"))
            bad = bytearray(sig)
            bad[engine.SALT_BYTES] ^= 1
            write_bytes(path("bad_sig.hex"), padded(bytes(bad)))
            done, _ = model.verify(logn, h, msg, bytes(bad))
            job(case, OP_VERIFY, logn, slot, half, msg, done, key_file=name("pk.hex"),
                msg_file=name("msg.hex"), sig_file=name("bad_sig.hex"))

        done, _ = model.zeroize(slot, half)
        job(case, OP_ZEROIZE, logn, slot, half, b"", done)
        done, _ = model.sign_det(slot, half, msg)
        job(case, OP_SIGN_DET, logn, slot, half, msg, done, msg_file=name("msg.hex"))

    with open(os.path.join(args.out, "jobs.txt"), "w") as out:
        out.write("\n".join(jobs) + "\n")
    print("wrote %d jobs to %s" % (len(jobs), args.out))


if __name__ == "__main__":
    main()
