"""Compare the output and the ring estimate with the model."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "llr_model"))
import llr_check  # noqa: E402

if __name__ == "__main__":
    llr_check.main()
