"""QPSK demapping at a bit error rate of 2e-2 with lock gaps, special values and noise estimates."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "llr_model"))
import llr_gen  # noqa: E402

scenario = llr_gen.defaults()
scenario.update({})

if __name__ == "__main__":
    llr_gen.main(scenario)
