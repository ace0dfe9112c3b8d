#!/usr/bin/env python3
"""16QAM stimulus for the closed fine frequency loop: corner training words and pilots."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cpr_loop"))
import gen  # noqa: E402

if __name__ == "__main__":
    gen.main(qam=True)
