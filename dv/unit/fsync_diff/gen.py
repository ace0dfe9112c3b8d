"""Differential decoding of QPSK with a slip."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

scenario = fsync_gen.defaults()
scenario.update({
    "superframes": 8,
    "diff": 1,
    "rotation": (3, 1),
    "skew": 5,
    "sigma": 40.0,
    "slips": [(0, 5 * 8192 + 64 * 33 + 10, 1)],
})

if __name__ == "__main__":
    fsync_gen.main(scenario)
