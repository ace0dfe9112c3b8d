"""QPSK with differential decoding to 16QAM by a commit tagged with a superframe start, through the frame
synchronizer and the demapper."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

scenario = fsync_gen.defaults()
scenario.update({
    "superframes": 9,
    "swap": 0,
    "rotation": (1, 2),
    "skew": -4,
    "sigma": 100.0,
    "diff": 1,
    "bubbles": 0.05,
    "mode_from": 5,
})

if __name__ == "__main__":
    fsync_gen.main(scenario)
