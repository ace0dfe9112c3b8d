"""No slip on QPSK pilots at a bit error rate of 2e-2 with spurious marginal flags at the rate
carrier recovery raises in noise, requiring a slip count of zero."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

# Flags per sub-block of cpr_marginal_noise, at P = 16 and at P = 128 (used from P = 32 on)
SPURIOUS_FLAGS = {16: 1.6e-3, 128: 2.7e-3}

scenario = fsync_gen.defaults()
scenario.update({
    "superframes": 40,
    "sigma": 512.0 / 2.054,
    "rotation": (0, 1),
    "skew": 1,
    "threshold": 40,
    "spurious_from": 0,
    "count_offsets": 1,
    "require_count": 1,
})

if __name__ == "__main__":
    parser = argparse.ArgumentParser(add_help=False)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    size = parser.parse_known_args()[0].symbols_per_beat
    scenario["spurious_flags"] = SPURIOUS_FLAGS[16 if size <= 16 else 128]
    fsync_gen.main(scenario)
