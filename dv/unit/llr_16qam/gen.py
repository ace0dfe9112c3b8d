"""16QAM demapping after a tagged mode change from QPSK, with saturation and the zero rule."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "llr_model"))
import llr_gen  # noqa: E402

scenario = llr_gen.defaults()
scenario.update({
    "modes": [0, 0, 1, 1, 1],
    "sigma": [250.0, 250.0, 130.0, 60.0, 130.0],
    "commit": (2, 1),
})

if __name__ == "__main__":
    llr_gen.main(scenario)
