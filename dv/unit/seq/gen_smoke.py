#!/usr/bin/env python3
"""Write the rf_falcon smoke test script: the constant image, the memory
images and the jobs with the completion status that the reference model
expects."""

import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from rfmodel import consts, engine, ntru  # noqa: E402

OP_VERIFY = 0x04
OP_ZEROIZE = 0x05

CFG = {"sampler_lanes": 2, "fp_pipes": 2, "key_slots": 2, "max_logn": 10}


class Script:
    def __init__(self):
        self.lines = []

    def const_image(self, image):
        for word in sorted(image):
            self.lines.append(f"const {word:x} {image[word]:x}")

    def mem(self, addr, data):
        for pos in range(0, len(data), 16):
            chunk = data[pos:pos + 16]
            self.lines.append(f"mem {addr + pos:x} {chunk.hex()}")

    def job(self, name, opcode, logn, tag, status, slot=0, half=0, key_addr=0, sig_addr=0,
            msg_addr=0, msg_len=0):
        self.lines.append(
            f"job {name} {opcode:x} {logn} {slot} {half} {tag:x} {key_addr:x} {sig_addr:x} "
            f"{msg_addr:x} {msg_len:x} {status}")

    def op(self, text):
        self.lines.append(text)


def model_signature(logn, seed, msg, rng):
    f, g, F, G = ntru.keygen(logn, seed=seed)
    model = engine.Engine(CFG)
    done, _ = model.load_key(0, 0, logn, f, g, F, G)
    if done.status != engine.OK:
        sys.exit(f"model LOAD_KEY at logn {logn} returned {done.name}")
    key = model._named_key(0, 0)
    salt = bytes(rng.randrange(256) for _ in range(engine.SALT_BYTES))
    seed_bytes = bytes(rng.randrange(256) for _ in range(engine.SEED_BYTES))
    done, sig = model.sign(0, 0, msg, salt, seed_bytes)
    if done.status != engine.OK:
        sys.exit(f"model SIGN at logn {logn} returned {done.name}")
    return model, list(key.h), sig


def expect_verify(model, logn, h, msg, sig):
    return model.verify(logn, h, msg, sig)[0].status


def build(seed):
    rng = random.Random(seed)
    script = Script()
    script.const_image(consts.image(CFG))

    # logn 2 signature, its message at an odd address
    msg2 = bytes(rng.randrange(256) for _ in range(45))
    model, h2, sig2 = model_signature(2, seed, msg2, rng)
    script.mem(0x1_0000, engine.encode_coefs(h2, signed=False))
    script.mem(0x1_1000, sig2)
    script.mem(0x1_2003, msg2)
    status = expect_verify(model, 2, h2, msg2, sig2)
    script.job("verify_logn2", OP_VERIFY, 2, 0x5100_0001, status, key_addr=0x1_0000,
               sig_addr=0x1_1000, msg_addr=0x1_2003, msg_len=len(msg2))

    # one message byte changed
    tampered = bytearray(msg2)
    tampered[7] ^= 0x20
    script.mem(0x1_3001, bytes(tampered))
    status = expect_verify(model, 2, h2, bytes(tampered), sig2)
    script.job("verify_tampered", OP_VERIFY, 2, 0x5100_0002, status, key_addr=0x1_0000,
               sig_addr=0x1_1000, msg_addr=0x1_3001, msg_len=len(tampered))

    # a public key coefficient equal to q
    h_bad = list(h2)
    h_bad[3] = consts.Q
    script.mem(0x1_4000, engine.encode_coefs(h_bad, signed=False))
    status = expect_verify(model, 2, h_bad, msg2, sig2)
    script.job("verify_h_range", OP_VERIFY, 2, 0x5100_0003, status, key_addr=0x1_4000,
               sig_addr=0x1_1000, msg_addr=0x1_2003, msg_len=len(msg2))

    # ZEROIZE of a slot that holds nothing
    script.job("zeroize_empty", OP_ZEROIZE, 0, 0x5100_0004, engine.OK, slot=1, half=1)

    # descriptors the engine refuses
    script.job("invalid_opcode", 0x07, 2, 0x5100_0005, engine.INVALID)
    script.job("invalid_logn", OP_VERIFY, 11, 0x5100_0006, engine.INVALID, key_addr=0x1_0000,
               sig_addr=0x1_1000, msg_addr=0x1_2003, msg_len=len(msg2))
    script.job("invalid_align", OP_VERIFY, 2, 0x5100_0007, engine.INVALID, key_addr=0x1_0008,
               sig_addr=0x1_1000, msg_addr=0x1_2003, msg_len=len(msg2))

    # logn 3 signature, a message that ends in the middle of a beat
    msg3 = bytes(rng.randrange(256) for _ in range(97))
    model3, h3, sig3 = model_signature(3, seed + 2, msg3, rng)
    script.mem(0x3_0000, engine.encode_coefs(h3, signed=False))
    script.mem(0x3_1000, sig3)
    script.mem(0x3_2005, msg3)
    status = expect_verify(model3, 3, h3, msg3, sig3)
    script.job("verify_logn3", OP_VERIFY, 3, 0x5100_000A, status, key_addr=0x3_0000,
               sig_addr=0x3_1000, msg_addr=0x3_2005, msg_len=len(msg3))

    # logn 9 signature with an empty message
    msg9 = b""
    model9, h9, sig9 = model_signature(9, seed + 1, msg9, rng)
    script.mem(0x2_0000, engine.encode_coefs(h9, signed=False))
    script.mem(0x2_1000, sig9)
    status = expect_verify(model9, 9, h9, msg9, sig9)
    script.job("verify_logn9", OP_VERIFY, 9, 0x5100_0008, status, key_addr=0x2_0000,
               sig_addr=0x2_1000, msg_addr=0x2_2000, msg_len=0)

    # logn 10 signature, the largest degree of the default build
    msg10 = bytes(rng.randrange(256) for _ in range(48))
    model10, h10, sig10 = model_signature(10, seed + 3, msg10, rng)
    script.mem(0x4_0000, engine.encode_coefs(h10, signed=False))
    script.mem(0x4_1000, sig10)
    script.mem(0x4_2000, msg10)
    status = expect_verify(model10, 10, h10, msg10, sig10)
    script.job("verify_logn10", OP_VERIFY, 10, 0x5100_000B, status, key_addr=0x4_0000,
               sig_addr=0x4_1000, msg_addr=0x4_2000, msg_len=len(msg10))

    # reset while the logn 9 VERIFY runs, then the logn 2 VERIFY again
    script.op("reset_during verify_logn9")
    script.job("verify_after_reset", OP_VERIFY, 2, 0x5100_0009,
               expect_verify(model, 2, h2, msg2, sig2), key_addr=0x1_0000, sig_addr=0x1_1000,
               msg_addr=0x1_2003, msg_len=len(msg2))
    script.op("end")
    return script


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    script = build(args.seed)
    Path(args.out).write_text("\n".join(script.lines) + "\n")


if __name__ == "__main__":
    main()
