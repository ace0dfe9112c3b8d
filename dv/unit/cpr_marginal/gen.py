#!/usr/bin/env python3
"""QPSK stimulus for chd_cpr with carrier phase steps near the quarter-turn ambiguity."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cpr"))
import gen  # noqa: E402

# Steps of 0.21 to 0.29 pi, alternating in sign, away from the resets at beats 600 and 1300
STEPS = [(beat, 5 * index, (-1) ** index * np.pi * (0.21 + 0.08 * index / 20))
         for index, beat in enumerate(list(range(100, 560, 70)) + list(range(700, 1260, 80))
                                      + list(range(1400, 2300, 130)))]

if __name__ == "__main__":
    gen.main(jumps=STEPS)
