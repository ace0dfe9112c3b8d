#!/usr/bin/env python3
"""QPSK stimulus for chd_cpr at the threshold SNR with no phase step."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cpr"))
import gen  # noqa: E402

# Es/N0 of the QPSK bit error rate 2e-2
THRESHOLD_SNR_DB = 6.3

if __name__ == "__main__":
    gen.main(snr_db=THRESHOLD_SNR_DB)
