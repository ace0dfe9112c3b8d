"""Soft reset and search restart in mid-traffic."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

scenario = fsync_gen.defaults()
scenario.update({
    "superframes": 12,
    "swap": 1,
    "rotation": (2, 1),
    "skew": -4,
    "sigma": 40.0,
    "reset_beat": 1700,
    "reset_cycles": 5,
    "restart_beat": 3900,
})

if __name__ == "__main__":
    fsync_gen.main(scenario)
