# Stimulus for the monitor's SNR figures on the DP-16QAM chain

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import framing  # noqa: E402
import toptest  # noqa: E402

ACQUISITION_SNR_DB = 18.0
ACQUISITION_SUPERFRAMES = 12
POINTS_DB = (14.0, 17.0, 20.0)
POINT_SUPERFRAMES = 8

# Use case 7's channel and seed 72's carrier offset, with a dispersion that the overlap-save
# block holds at P = 16. Every SNR step falls on a window boundary of the input SNR.
LINK = channel.Channel(
    mode="16qam",
    cd_ps_nm=100.0,
    dgd_ps=50.0,
    pdl_db=1.5,
    sop="random",
    freq_offset_hz=-2.4e9,
    linewidth_hz=500e3,
    snr_db=ACQUISITION_SNR_DB,
    adc_rms=32.0,
    start_symbol=0,
    snr_steps=tuple(((ACQUISITION_SUPERFRAMES + number * POINT_SUPERFRAMES) * framing.SUPERFRAME,
                     snr) for number, snr in enumerate(POINTS_DB)),
)


def schedule():
    """(first superframe, SNR) of the acquisition and of every point."""
    return [(0, ACQUISITION_SNR_DB)] + [(ACQUISITION_SUPERFRAMES + number * POINT_SUPERFRAMES, snr)
                                        for number, snr in enumerate(POINTS_DB)]


if __name__ == "__main__":
    toptest.generate(sys.argv[1:], LINK, ACQUISITION_SUPERFRAMES + POINT_SUPERFRAMES * len(POINTS_DB),
                     {"lock_beats": 6000, "watchdog_cycles": 100000, "fe_gain": 512})
