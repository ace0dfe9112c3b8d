# Stimulus for a DP-QPSK link with the same data on both polarizations

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import toptest  # noqa: E402

EARLY_CMA = toptest.load_test_module("top_qpsk_early_cma", "gen")
SUPERFRAMES = EARLY_CMA.SUPERFRAMES
LOCK_LIMIT_BEATS = EARLY_CMA.LOCK_LIMIT_BEATS
SETTINGS = EARLY_CMA.SETTINGS


def link(seed):
    # Draw the sampling phase from its own generator, so the emulator's draws stay as they are
    phase = np.random.default_rng(seed + 65537).uniform(0.0, 2.0)
    return channel.Channel(
        mode="qpsk",
        sop="near_identity",
        snr_db=22.0,
        adc_rms=32.0,
        timing_offset=float(phase),
        same_data=True,
    )


def jones_angle(jones):
    """Rotation angle of a unitary Jones matrix from the identity, less its common phase."""
    special = jones / np.sqrt(np.linalg.det(jones))
    return float(np.arccos(min(abs(special.trace().real) / 2, 1.0)))


if __name__ == "__main__":
    argv = sys.argv[1:]
    chosen = link(toptest.options(argv).seed)
    _, _, tx = toptest.generate(argv, chosen, SUPERFRAMES, SETTINGS)
    print("gen: SOP %.3f rad from the identity, sampling phase %.3f samples"
          % (jones_angle(tx["jones"]), chosen.timing_offset))
