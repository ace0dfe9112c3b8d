# Stimulus for the DP-16QAM chain under fast SOP rotation

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import framing  # noqa: E402
import toptest  # noqa: E402

ACQUISITION_SUPERFRAMES = 12
MEASURED_SUPERFRAMES = 16
ACQUISITION_SNR_DB = 20.0
MEASURED_SNR_DB = 13.46
START_SYMBOL = 2711

# Turn the SOP as far per beat of 16 symbols as 100 krad/s turns it per beat of 128
SOP_RATE_RAD_S = 8.0e5

# Use case 4's channel, with a dispersion that the overlap-save block holds at P = 16
LINK = channel.Channel(
    mode="16qam",
    cd_ps_nm=100.0,
    dgd_ps=50.0,
    pdl_db=1.5,
    sop="random",
    sop_rate_rad_s=SOP_RATE_RAD_S,
    freq_offset_hz=2.5e9,
    linewidth_hz=500e3,
    snr_db=ACQUISITION_SNR_DB,
    adc_rms=32.0,
    start_symbol=START_SYMBOL,
    snr_steps=((ACQUISITION_SUPERFRAMES * framing.SUPERFRAME - START_SYMBOL, MEASURED_SNR_DB),),
)

if __name__ == "__main__":
    # Lock at 20 dB with the SOP turning from the first sample, then drop near the threshold
    toptest.generate(sys.argv[1:], LINK, ACQUISITION_SUPERFRAMES + MEASURED_SUPERFRAMES,
                     {"lock_beats": 5000, "watchdog_cycles": 100000, "fe_gain": 512})
