"""Quiet superframes whose noise energy saturates the scale, between noisy ones, with no idle cycles."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "llr_model"))
import llr_gen  # noqa: E402

scenario = llr_gen.defaults()
scenario.update({
    "modes": [1, 1, 1, 1, 1],
    "sigma": [130.0, 8.0, 130.0, 8.0, 60.0],
    "special": True,
    "bubbles": 0.0,
})

if __name__ == "__main__":
    llr_gen.main(scenario)
