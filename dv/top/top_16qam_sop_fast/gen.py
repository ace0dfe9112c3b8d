# Stimulus for the DP-16QAM chain under fast SOP rotation

import importlib.util
import pathlib
import sys

# Reuse the link of top_16qam_sop_rotation with the faster turn
ROTATION = pathlib.Path(__file__).resolve().parents[1] / "top_16qam_sop_rotation" / "gen.py"
_spec = importlib.util.spec_from_file_location("rotation_gen", ROTATION)
rotation = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(rotation)

ACQUISITION_SUPERFRAMES = rotation.ACQUISITION_SUPERFRAMES
MEASURED_SUPERFRAMES = rotation.MEASURED_SUPERFRAMES
MEASURED_SNR_DB = rotation.MEASURED_SNR_DB

# Turn the SOP as far per beat of 16 symbols as 100 krad/s turns it per beat of 128
SOP_RATE_RAD_S = 8.0e5
LINK = rotation.link(SOP_RATE_RAD_S)

if __name__ == "__main__":
    rotation.generate(sys.argv[1:], LINK)
