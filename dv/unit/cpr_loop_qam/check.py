#!/usr/bin/env python3
"""Phase continuity and tracking quality of the 16QAM output with the frequency loop closed."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cpr"))
import check  # noqa: E402

if __name__ == "__main__":
    check.main(max_rms=0.25)
