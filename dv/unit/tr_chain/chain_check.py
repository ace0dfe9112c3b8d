# Checks shared by the timing recovery chain tests

import argparse
import json
import pathlib
import sys

import numpy as np

SLIP_ADVANCE = 1
SLIP_RETARD = 2
TAU_FRAC = 1024
RATE_FRAC = 2 ** 28

# Limits of every case
LOCK_EDGES = 1000
SETTLE_EDGES = 512
TAU_RMS = 0.1
TAU_PEAK = 0.35
SLIP_MARGIN = 2
TONE_WINDOW = 4096
PULL_IN = 0.003
CLAMP_PPM = 150.0
FULL_HOLD = 1024


class Checks:
    def __init__(self):
        self.count = 0
        self.failures = []

    def expect(self, condition, text):
        self.count += 1
        print("check: %s %s" % ("ok  " if condition else "FAIL", text), flush=True)
        if not condition:
            self.failures.append(text)


def wrap(value, period):
    return (value + period / 2) % period - period / 2


def output_timing(beats, samples):
    """Timing phase in samples of the output stream, per window, from the clock tone of |x|^2."""
    power = np.sum(beats.reshape(len(beats), 2, samples, 2).astype(float) ** 2, axis=(1, 3))
    stream = power.reshape(-1)
    windows = len(stream) // TONE_WINDOW
    stream = stream[:windows * TONE_WINDOW].reshape(windows, TONE_WINDOW)
    sign = (-1.0) ** np.arange(TONE_WINDOW)
    tone = stream @ sign
    # A lost or repeated sample turns the tone by half its period
    return np.where(tone >= 0, 0.0, 1.0), np.abs(tone) / np.sqrt(np.sum(stream ** 2, axis=1))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    meta = json.loads((out / "run.json").read_text())
    samples = 2 * args.symbols_per_beat
    checks = Checks()
    ppm = meta["clock_ppm"]
    hold = meta["hold_edges"]
    drift = samples * ppm * 1e-6

    # Read the logs
    edges = np.loadtxt(out / "edges.txt", dtype=np.int64, ndmin=2)
    blocks = np.loadtxt(out / "blocks.txt", dtype=np.int64, ndmin=2)
    beat_lines = (out / "beats.txt").read_text().splitlines()
    beats = np.array([[int(word) for word in line.split()[3:]] for line in beat_lines])
    print("check: %d band edges, %d blocks, %d output beats, %+.0f ppm, %.0f dB"
          % (len(edges), len(blocks), len(beats), ppm, meta["snr_db"]), flush=True)
    enable = edges[:, 2].astype(bool)
    tau = edges[:, 3] / TAU_FRAC
    rate = edges[:, 4] / RATE_FRAC
    locked = edges[:, 5].astype(bool)
    slips = edges[:, 6]
    overflow = edges[:, 7]
    checks.expect(enable.any(), "the loop was enabled")
    if not enable.any():
        finish(checks)
    start = int(np.argmax(enable))
    check_centre(checks, out, meta, args.symbols_per_beat, start)
    preload = rate[start]
    print("check: rate %.5f sample per beat after the preload, drift %.5f" % (preload, drift))
    checks.expect(abs(preload) <= samples * CLAMP_PPM * 1e-6 + 1 / RATE_FRAC,
                  "preload within the %.0f ppm clamp" % CLAMP_PPM)
    if hold >= FULL_HOLD:
        checks.expect(abs(preload - drift) < PULL_IN,
                      "preload within %.3f sample per beat of the drift" % PULL_IN)

    # Check the lock time and that lock holds
    lock_index = np.flatnonzero(locked[start:])
    lock_time = int(lock_index[0]) if len(lock_index) else None
    print("check: locked after %s band edges" % lock_time)
    checks.expect(lock_time is not None and lock_time <= LOCK_EDGES,
                  "locked within %d band edges of loop_enable" % LOCK_EDGES)
    if lock_time is None:
        lock_time = LOCK_EDGES
    settled = start + lock_time + SETTLE_EDGES
    checks.expect(locked[start + lock_time:].all(), "lock holds to the end, %d band edges unlocked"
                  % int(np.sum(~locked[start + lock_time:])))
    checks.expect(settled + 1024 < len(edges), "run continues 1,024 band edges after settling")

    # Unwrap tau over the slips and check that it settles on the drift
    unwrapped = np.unwrap(2 * np.pi * tau) / (2 * np.pi)
    span = np.arange(settled, len(edges))
    fit = np.polyfit(span, unwrapped[span], 1)
    residual = unwrapped[span] - np.polyval(fit, span)
    print("check: tau slope %.5f sample per band edge, residual rms %.3f, peak %.3f sample"
          % (fit[0], np.sqrt(np.mean(residual ** 2)), np.max(np.abs(residual))))
    checks.expect(abs(fit[0] - drift) < 0.1 * abs(drift) + 2e-4,
                  "tau follows the drift of %.5f sample per beat" % drift)
    checks.expect(np.sqrt(np.mean(residual ** 2)) < TAU_RMS, "tau jitter below %.2f sample rms" % TAU_RMS)
    checks.expect(np.max(np.abs(residual)) < TAU_PEAK, "tau within %.2f sample of its track" % TAU_PEAK)
    checks.expect(abs(np.mean(rate[span]) - drift) < 0.1 * abs(drift) + 2e-4,
                  "integrator %.5f on the drift" % np.mean(rate[span]))

    # Check the slips against the clock offset
    enabled_slips = int(slips[-1] - slips[start])
    tracked_edges = len(edges) - (start + lock_time)
    expected = abs(drift) * tracked_edges
    tracked_slips = int(slips[-1] - slips[start + lock_time])
    print("check: %d slips after loop_enable, %d in lock, %.1f expected in lock"
          % (enabled_slips, tracked_slips, expected))
    if ppm == 0:
        checks.expect(enabled_slips == 0, "no slip at zero clock offset")
    else:
        checks.expect(abs(tracked_slips - expected) <= SLIP_MARGIN,
                      "slips in lock within %d of the clock offset" % SLIP_MARGIN)
    direction = SLIP_ADVANCE if drift > 0 else SLIP_RETARD
    windows = blocks[:, 1]
    wrong = int(np.sum((windows != 0) & (windows != direction)))
    checks.expect(ppm == 0 or wrong == 0, "%d slipped blocks against the clock offset" % wrong)

    # Check the gearbox
    checks.expect(int(overflow[-1]) == 0, "no gearbox overflow below capacity")
    delivered = int(np.sum(np.where(windows == SLIP_ADVANCE, samples + 1,
                                    np.where(windows == SLIP_RETARD, samples - 1, samples))))
    residue = delivered - len(beats) * samples
    print("check: %d samples in blocks, %d in output beats" % (delivered, len(beats) * samples))
    checks.expect(0 <= residue < 2 * samples, "output beats hold every block sample")

    # Check that the output stream keeps its timing through the slips
    first_beat = int(np.searchsorted(np.arange(len(beats)), settled))
    sign, strength = output_timing(beats[first_beat:], samples)
    flips = int(np.sum(np.abs(np.diff(sign)) > 0))
    print("check: %d tone windows after settling, %d half-period jumps, tone strength %.3f"
          % (len(sign), flips, float(np.median(strength))))
    checks.expect(len(sign) >= 8, "at least eight tone windows")
    checks.expect(flips == 0, "output stream has no lost or repeated sample")
    finish(checks)


def check_centre(checks, out, meta, symbols_per_beat, start):
    """Centre search before the loop starts, and the handover to the given frequency."""
    bins = meta["freq_offset_hz"] * 4 * symbols_per_beat / (2 * meta["symbol_rate"])
    moves = np.loadtxt(out / "centre.txt", dtype=np.int64, ndmin=2).reshape(-1, 5)
    for cycle, edge, centre, done, search in moves:
        print("check: centre at bin %d after %d band edges, search %d, stopped %d"
              % (centre, edge, search, done))
    searched = meta["centre_search_edge"] > 0
    given = meta["foe_freq_edge"] > 0
    if searched:
        before = moves[moves[:, 1] <= start]
        centre = int(before[-1, 2]) if len(before) else 0
        print("check: carrier at %.2f bins, centre %d when the loop starts" % (bins, centre))
        checks.expect(abs(centre - bins) <= 0.5, "search within half a bin of the carrier")
        steps = np.abs(np.diff(np.concatenate(([0], before[:, 2]))))
        checks.expect(bool(np.all(steps <= 1)), "search moves one bin at a time")
    if given:
        after = moves[moves[:, 1] >= meta["foe_freq_edge"]]
        centre = int(after[-1, 2]) if len(after) else (int(moves[-1, 2]) if len(moves) else 0)
        frequency_bins = meta["foe_freq"] * 4 * symbols_per_beat / 2 ** 25
        print("check: frequency at %.3f bins, centre %d at the end" % (frequency_bins, centre))
        checks.expect(abs(centre - frequency_bins) <= 0.75, "handover within three quarters of a bin")
    if not searched and not given:
        checks.expect(len(moves) == 0, "centre held at zero without centring")


def finish(checks):
    if checks.failures:
        print("check: %d of %d checks failed" % (len(checks.failures), checks.count))
        print("TEST FAILED")
        sys.exit(1)
    print("check: all %d checks passed" % checks.count)
    print("TEST PASSED")
    sys.exit(0)
