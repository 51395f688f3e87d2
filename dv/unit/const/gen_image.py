#!/usr/bin/env python3
"""Write the constant-store image of the reference model as address and value
pairs in a shuffled order, so that partial table entries are written in any
order."""

import argparse
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from rfmodel import consts  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--max-logn", type=int, default=10)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    image = consts.image({"max_logn": args.max_logn})
    words = sorted(image.items())
    random.Random(args.seed).shuffle(words)
    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("".join(f"{addr:04x} {value:08x}\n" for addr, value in words))


if __name__ == "__main__":
    main()
