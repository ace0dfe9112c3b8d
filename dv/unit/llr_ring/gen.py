"""Ring estimate for the equalizer: a mode change, the clamp at both ends, pilot errors, a lost
frame lock and a ring clear."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "llr_model"))
import llr_gen  # noqa: E402

scenario = llr_gen.defaults()
scenario.update({
    "superframes": 12,
    "modes": [0] + [1] * 11,
    "sigma": [100.0, 60.0, 60.0, 300.0, 10.0] + [60.0] * 7,
    "commit": (1, 1),
    "bad_pilots": {6: 40},
    "unlocked": [(0, 40), (3900, 3910)],
    "ring_clear": [(4500, 4501)],
    "ring_sets_min": 5,
})

if __name__ == "__main__":
    llr_gen.main(scenario)
