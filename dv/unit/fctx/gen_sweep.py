#!/usr/bin/env python3
"""Write the LOAD_KEY job script of the initial-state sweep.

One LOAD_KEY per degree from logn 2 to 10, each checked row by row against the
key regions of dv/model (rfmodel). Several keys are written per degree; the job
script of seed s uses key s modulo the key count, so the sweep covers every key.
"""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, HERE)

from rfmodel import consts, engine, ntru  # noqa: E402
from gen_cases import OP_LOAD_KEY, region_rows, write_bytes  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--keys", type=int, default=3, help="keys per degree (default 3)")
    parser.add_argument("--logn", type=int, nargs="+", default=list(range(2, 11)))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    cfg = {"max_logn": 10, "key_slots": 2}
    image = consts.image(cfg)
    with open(os.path.join(args.out, "const_words.hex"), "w") as out:
        for word in range(8192):
            out.write("%08x\n" % image.get(word, 0))

    scripts = [[] for _ in range(args.keys)]
    case = 0
    for logn in args.logn:
        for key in range(args.keys):
            f, g, F, G = ntru.keygen(logn, seed="sweep-%d-%d" % (logn, key))
            write_bytes(os.path.join(args.out, "case%d_key.hex" % case),
                        engine.key_image(f, g, F, G))
            model = engine.Engine(cfg)
            done, _ = model.load_key(0, 0, logn, f, g, F, G)
            if done.status != engine.OK:
                raise SystemExit("model rejects sweep key %d of logn %d" % (key, logn))
            with open(os.path.join(args.out, "case%d_rows.hex" % case), "w") as out:
                out.write("\n".join(region_rows(model.regions[(0, 0)])) + "\n")
            scripts[key].append("%d 0 %d %d 0 65535 %d 0 case%d_key.hex case%d_msg.hex - - case%d_rows.hex 0 -"
                                % (OP_LOAD_KEY, logn, case, done.status, case, case, case))
            write_bytes(os.path.join(args.out, "case%d_msg.hex" % case), b"")
            case += 1

    for key, lines in enumerate(scripts):
        folder = os.path.join(args.out, "key%d" % key)
        os.makedirs(folder, exist_ok=True)
        for name in os.listdir(args.out):
            if name.endswith(".hex") and not os.path.exists(os.path.join(folder, name)):
                os.symlink(os.path.join("..", name), os.path.join(folder, name))
        with open(os.path.join(folder, "jobs.txt"), "w") as out:
            out.write("\n".join(lines) + "\n")
    print("wrote %d keys over logn %s to %s" % (case, args.logn, args.out))


if __name__ == "__main__":
    main()
