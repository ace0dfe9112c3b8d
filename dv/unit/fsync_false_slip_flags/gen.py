"""No slip on QPSK pilots at a bit error rate of 2e-2 with spurious marginal flags at the rate
carrier recovery raises in noise, requiring a slip count of zero."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

# Flags per sub-block of cpr_marginal_noise at P = 16
SPURIOUS_FLAGS = 1.6e-3

scenario = fsync_gen.defaults()
scenario.update({
    "superframes": 40,
    "sigma": 512.0 / 2.054,
    "rotation": (0, 1),
    "skew": 1,
    "threshold": 40,
    "spurious_flags": SPURIOUS_FLAGS,
    "spurious_from": 0,
    "count_offsets": 1,
    "require_count": 1,
})

if __name__ == "__main__":
    fsync_gen.main(scenario)
