"""Compare the output with the model."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_check  # noqa: E402

if __name__ == "__main__":
    fsync_check.main()
