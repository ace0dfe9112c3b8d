#!/usr/bin/env python3
"""Count the marginal flags that the run compared, which the testbench checked against the model."""

import argparse
import os

MIN_FLAGS = 10


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    blocks = 2 * args.symbols_per_beat // 8
    flags = 0
    beats = 0
    with open(os.path.join(args.out, "expected.txt")) as handle:
        for line in handle:
            values = line.split()
            if values:
                flags += sum(int(v) for v in values[-blocks:])
                beats += 1
    print(f"cpr check: {flags} marginal sub-blocks in {beats} expected beats")
    if flags < MIN_FLAGS:
        raise SystemExit(f"cpr check: fewer than {MIN_FLAGS} marginal sub-blocks, the flags are not exercised")
    print("cpr check: passed")


if __name__ == "__main__":
    main()
