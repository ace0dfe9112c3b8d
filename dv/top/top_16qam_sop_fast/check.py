# Bit error rate, lock and polarization of the DP-16QAM chain under fast SOP rotation

import importlib.util
import pathlib
import sys

# Run the checks of top_16qam_sop_rotation, which take their settings from this folder's gen.py
CHECK = pathlib.Path(__file__).resolve().parents[1] / "top_16qam_sop_rotation" / "check.py"

if __name__ == "__main__":
    spec = importlib.util.spec_from_file_location("rotation_check", CHECK)
    rotation_check = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(rotation_check)
    rotation_check.main(sys.argv[1:])
