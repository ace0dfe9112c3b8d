"""Soft reset in mid-traffic in 16QAM mode."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "llr_model"))
import llr_gen  # noqa: E402

scenario = llr_gen.defaults()
scenario.update({
    "modes": [1, 1, 1, 1, 1],
    "sigma": [130.0] * 5,
    "reset": (1200, 4),
})

if __name__ == "__main__":
    llr_gen.main(scenario)
