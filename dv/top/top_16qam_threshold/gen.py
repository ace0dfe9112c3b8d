# Stimulus for the DP-16QAM chain near the threshold SNR

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import framing  # noqa: E402
import toptest  # noqa: E402

ACQUISITION_SUPERFRAMES = 12
MEASURED_SUPERFRAMES = 13
ACQUISITION_SNR_DB = 20.0
MEASURED_SNR_DB = 13.46
START_SYMBOL = 1096

# Use case 1's channel, but with a dispersion that the overlap-save block holds at P = 16
LINK = channel.Channel(
    mode="16qam",
    cd_ps_nm=100.0,
    dgd_ps=50.0,
    pdl_db=1.5,
    sop="random",
    freq_offset_hz=2.5e9,
    linewidth_hz=500e3,
    snr_db=ACQUISITION_SNR_DB,
    adc_rms=32.0,
    start_symbol=START_SYMBOL,
    snr_steps=((ACQUISITION_SUPERFRAMES * framing.SUPERFRAME - START_SYMBOL, MEASURED_SNR_DB),),
)


def generate(argv):
    # Lock at 20 dB, then drop to the middle point of the use case 1 sweep
    toptest.generate(argv, LINK, ACQUISITION_SUPERFRAMES + MEASURED_SUPERFRAMES,
                     {"lock_beats": 5000, "watchdog_cycles": 100000, "fe_gain": 512})


if __name__ == "__main__":
    generate(sys.argv[1:])
