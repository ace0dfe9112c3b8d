#!/usr/bin/env python3
"""Rate of marginal flags in noise, from the expected flags the testbench matched."""

import argparse
import os

# The spurious flag rate per sub-block that the frame synchronizer's burst tests assume
MAX_RATE = 1.0 / 256


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    blocks = args.symbols_per_beat // 8
    flags = 0
    sub_blocks = 0
    with open(os.path.join(args.out, "expected.txt")) as handle:
        for line in handle:
            values = line.split()
            if values:
                flags += sum(int(v) for v in values[-2 * blocks:])
                sub_blocks += 2 * blocks
    if sub_blocks == 0:
        raise SystemExit("cpr check: no expected beats")
    rate = flags / sub_blocks
    print(f"cpr check: {flags} marginal flags in {sub_blocks} sub-blocks, {rate:.2e} per sub-block "
          f"against at most {MAX_RATE:.2e}")
    if rate > MAX_RATE:
        raise SystemExit("cpr check: marginal flags in noise above the rate the frame synchronizer "
                         "is tested with")
    print("cpr check: passed")


if __name__ == "__main__":
    main()
