# Stimulus for acquisition of a clean DP-QPSK link near the threshold

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import toptest  # noqa: E402

# Run 1,500 beats past the lock limit, so the lock that delivers the data is judged on
# three whole superframes
SUPERFRAMES = 42
LOCK_LIMIT_BEATS = 20000

LINK = channel.Channel(
    mode="qpsk",
    sop="random",
    snr_db=9.0,
    adc_rms=32.0,
)

SETTINGS = {
    "lock_beats": LOCK_LIMIT_BEATS,
    "watchdog_cycles": 40000,
    "cdc_control": 0x50,
    "clock_hold": 256,
    "foe_control": 0x0674,
}

if __name__ == "__main__":
    toptest.generate(sys.argv[1:], LINK, SUPERFRAMES, SETTINGS)
