# Stimulus for forced cycle slips

import math
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import framing  # noqa: E402
import toptest  # noqa: E402

SUPERFRAMES = 14
START_SYMBOL = 3000

# Place the phase jumps
JUMPS = ((8, 3000, 1), (9, 20, -1), (10, 4128, 2), (11, 6001, 1))


def stream_symbol(superframe, position):
    return superframe * framing.SUPERFRAME + position - START_SYMBOL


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
    phase_jumps=tuple((stream_symbol(sf, position), quarters * math.pi / 2)
                      for sf, position, quarters in JUMPS),
)

if __name__ == "__main__":
    toptest.generate(sys.argv[1:], LINK, SUPERFRAMES,
                     {"lock_beats": 5000, "watchdog_cycles": 70000, "fe_gain": 512})
