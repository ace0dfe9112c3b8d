#!/usr/bin/env python3
"""Marginal flags at the carrier phase steps, from the expected flags the testbench matched."""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from gen import STEPS  # noqa: E402

SUB_BLOCK = 8


def read_flags(out, p):
    """Marginal flags per released beat and polarization, from expected.txt."""
    blocks = p // SUB_BLOCK
    flags = {}
    with open(os.path.join(out, "expected.txt")) as handle:
        for line in handle:
            values = line.split()
            if values:
                marks = [int(v) for v in values[-2 * blocks:]]
                flags[int(values[1])] = (marks[:blocks], marks[blocks:])
    return flags


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    p = args.symbols_per_beat
    blocks = p // SUB_BLOCK
    flags = read_flags(args.out, p)
    total = sum(sum(x) + sum(y) for x, y in flags.values())
    print(f"cpr check: {total} marginal sub-blocks in {len(flags)} expected beats")

    # Find each step's flag: in the sub-block that holds it, the next one, or none
    held = following = missed = 0
    flagged_blocks = set()
    for beat, symbol, angle in STEPS:
        block = beat * blocks + (symbol % p) // SUB_BLOCK
        for pol in range(2):
            def flag(index):
                marks = flags.get(index // blocks)
                return bool(marks and marks[pol][index % blocks])
            if flag(block):
                held += 1
                where = "in the sub-block that holds it"
                flagged_blocks.add((pol, block))
            elif flag(block + 1):
                following += 1
                where = "in the next sub-block"
                flagged_blocks.add((pol, block + 1))
            else:
                missed += 1
                where = "not flagged"
            print(f"cpr check: step of {angle / 3.141592653589793:+.3f} pi at beat {beat} symbol "
                  f"{symbol % p}, polarization {pol}: {where}")
    steps = 2 * len(STEPS)
    stray = total - len(flagged_blocks)
    print(f"cpr check: {held} of {steps} steps flagged in the sub-block that holds them, "
          f"{following} in the next, {missed} missed, {stray} other flags")
    if missed:
        raise SystemExit("cpr check: a step was not flagged")
    print("cpr check: passed")


if __name__ == "__main__":
    main()
