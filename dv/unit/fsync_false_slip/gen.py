"""No slip on QPSK pilots at a bit error rate of 2e-2 over a long run."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

scenario = fsync_gen.defaults()
scenario.update({
    "superframes": 40,
    "sigma": 512.0 / 2.054,
    "rotation": (0, 1),
    "skew": 1,
    "threshold": 40,
})

if __name__ == "__main__":
    fsync_gen.main(scenario)
