# Stimulus for an ADC saturation burst in traffic

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import framing  # noqa: E402
import toptest  # noqa: E402

SUPERFRAMES = 28
START_SYMBOL = 1000

# Place the saturation burst
BURST_FIRST = 8 * framing.SUPERFRAME + 2000 - START_SYMBOL
BURST_SYMBOLS = 2000
BURST_GAIN = 8.0

LINK = channel.Channel(
    mode="qpsk",
    cd_ps_nm=100.0,
    dgd_ps=5.0,
    sop="random",
    freq_offset_hz=1.0e9,
    linewidth_hz=500e3,
    snr_db=20.0,
    adc_rms=32.0,
    start_symbol=START_SYMBOL,
    saturation=((BURST_FIRST, BURST_SYMBOLS, BURST_GAIN),),
)

if __name__ == "__main__":
    out, adc, tx = toptest.generate(sys.argv[1:], LINK, SUPERFRAMES,
                                    {"lock_beats": 5000, "watchdog_cycles": 100000,
                                     "fe_gain": 512})
    rails = np.sum((adc == -128) | (adc == 127), axis=1)
    print("gen: samples at a rail per lane %s" % rails.tolist())
