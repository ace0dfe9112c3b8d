# Stimulus for timing slips in the blocks that carry the training word

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import framing  # noqa: E402
import toptest  # noqa: E402

SUPERFRAMES = 24

# One sample of drift per superframe, so that the slips keep their place in it
CLOCK_PPM = -1e6 / (2 * framing.SUPERFRAME)

# Start the stream where the slips of seed 1 at P = 16 fall on the training word
START_SYMBOL = 1344

LINK = channel.Channel(
    mode="qpsk",
    cd_ps_nm=100.0,
    dgd_ps=5.0,
    sop="random",
    freq_offset_hz=1.0e9,
    linewidth_hz=500e3,
    clock_ppm=CLOCK_PPM,
    snr_db=20.0,
    adc_rms=32.0,
    start_symbol=START_SYMBOL,
)

if __name__ == "__main__":
    toptest.generate(sys.argv[1:], LINK, SUPERFRAMES,
                     {"lock_beats": 5000, "watchdog_cycles": 30000, "fe_gain": 512})
