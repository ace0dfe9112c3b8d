"""Differential decoding switched on by a commit tagged with a superframe start."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

scenario = fsync_gen.defaults()
scenario.update({
    "superframes": 8,
    "swap": 1,
    "rotation": (2, 3),
    "skew": -6,
    "sigma": 40.0,
    "diff_from": 5,
    "bubbles": 0.05,
})

if __name__ == "__main__":
    fsync_gen.main(scenario)
