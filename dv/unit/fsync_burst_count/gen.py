"""The phase excursions and slips of fsync_burst, requiring every injected slip to be counted."""

import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "fsync_model"))
import fsync_gen  # noqa: E402

spec = importlib.util.spec_from_file_location("burst", os.path.join(HERE, "..", "fsync_burst", "gen.py"))
burst = importlib.util.module_from_spec(spec)
spec.loader.exec_module(burst)
scenario = dict(burst.scenario, require_count=1)

if __name__ == "__main__":
    fsync_gen.main(scenario)
