#!/usr/bin/env python3
# ============================================================================
# auth_gen.py
# PRESENT-80 table for the unlock unit testbench
# ============================================================================

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import jlb_present as present  # noqa: E402

NUM_KEYS = 16
NUM_WORDS = 64
NUM_VECTORS = 20


def main():
    parser = argparse.ArgumentParser(description="unlock responses of the reference model")
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    # TRNG words, and the zero challenge a response without a challenge meets
    words = [rng.getrandbits(64) for _ in range(NUM_WORDS)]
    texts = words + [0]

    lines = []
    for k in range(NUM_KEYS):
        key = rng.getrandbits(80)
        neighbour = key ^ (1 << rng.randrange(80))
        lines.append(f"key {k:x} {key:x} {neighbour:x} 0")
        for text in texts:
            lines.append(f"text {k:x} {text:x} {present.encrypt(key, text):x} "
                         f"{present.encrypt(neighbour, text):x}")
    for word in words:
        lines.append(f"word {word:x} 0 0 0")
    vectors = [(0, 0), ((1 << 80) - 1, 0), (0, (1 << 64) - 1), ((1 << 80) - 1, (1 << 64) - 1)]
    vectors += [(rng.getrandbits(80), rng.getrandbits(64)) for _ in range(NUM_VECTORS)]
    for key, text in vectors:
        lines.append(f"vector {key:x} {text:x} {present.encrypt(key, text):x} 0")

    with open(os.path.join(args.outdir, "present_table.txt"), "w") as f:
        f.write("\n".join(lines) + "\nend 0 0 0 0\n")
    print(f"auth_gen: {NUM_KEYS} keys, {NUM_WORDS} words, {NUM_VECTORS} vectors")


if __name__ == "__main__":
    main()
