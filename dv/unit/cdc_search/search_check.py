"""Checks of the band centre search tests against the reference model."""

import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import reference  # noqa: E402

import search_gen  # noqa: E402

# The transforms round every stage, so the window sums may differ from the
# floating-point model by a few parts in a thousand. Decisions whose imbalance is
# within TIE of the window total may go either way.
SUM_TOLERANCE = 0.01
TIE = 0.01


class Checks:
    def __init__(self):
        self.count = 0
        self.failures = []

    def expect(self, condition, text):
        self.count += 1
        print("check: %s %s" % ("ok  " if condition else "FAIL", text), flush=True)
        if not condition:
            self.failures.append(text)


def runs_of(decisions):
    """Split the decisions into searches, each ending at a stop."""
    runs, current = [], []
    for row in decisions:
        current.append(row)
        if row[6]:
            runs.append(current)
            current = []
    if current:
        runs.append(current)
    return runs


def main():
    args = search_gen.options(sys.argv[1:], check=True)
    out = pathlib.Path(args.out)
    meta = json.loads((out / "run.json").read_text())
    checks = Checks()
    beats = np.load(out / "beats.npy")
    blocks = np.loadtxt(out / "blocks.txt", dtype=np.int64, ndmin=2).reshape(-1, 3)
    decisions = np.loadtxt(out / "decisions.txt", dtype=np.int64, ndmin=2).reshape(-1, 7)
    samples = 2 * args.symbols_per_beat
    model = reference.BandCentring(samples, meta["blocks_log2"])
    print("check: %d decisions over %d blocks, %d beats played"
          % (len(decisions), len(blocks), len(beats)), flush=True)

    # Find the blocks each decision needs by replaying the rule on the design's sums
    expected = []
    rule = None
    for cycle, index, before, after, upper, lower, stopped in decisions:
        if rule is None or rule.done:
            rule = reference.BandCentring(samples, meta["blocks_log2"])
        expected.append(rule.blocks)
        rule.upper, rule.lower, rule.count = int(upper), int(lower), rule.blocks
        rule.decide()

    # Compare the window sums of every step with the model's on the same blocks
    worst = 0.0
    for (cycle, index, before, after, upper, lower, stopped), expected_blocks in zip(decisions,
                                                                                     expected):
        tags = blocks[blocks[:, 2] == index, 1]
        model_upper = model_lower = 0
        for tag in tags:
            previous = beats[tag - 2] if tag >= 2 else np.zeros((2, samples))
            spectrum = np.fft.fft(np.concatenate((previous, beats[tag - 1]), axis=1), axis=1)
            block_upper, block_lower = model.powers(spectrum, before)
            model_upper += block_upper
            model_lower += block_lower
        error = max(abs(upper - model_upper), abs(lower - model_lower)) / max(
            model_upper + model_lower, 1)
        worst = max(worst, error)
        imbalance = (model_upper - model_lower) / max(model_upper + model_lower, 1)
        print("check: step %d, %d blocks, centre %d to %d%s, upper %d lower %d, model %d %d, "
              "imbalance %+.4f" % (index, len(tags), before, after, " stopped" if stopped else "",
                                   upper, lower, model_upper, model_lower, imbalance), flush=True)
        checks.expect(len(tags) == expected_blocks, "step %d integrates %d blocks" % (index, len(tags)))
        rtl_sign = int(np.sign(upper - lower))
        checks.expect(abs(imbalance) < TIE or rtl_sign == int(np.sign(imbalance)),
                      "step %d imbalance has the model's sign" % index)
    print("check: worst window sum error %.4f of the total" % worst)
    checks.expect(worst <= SUM_TOLERANCE, "window sums within %.2f of the model" % SUM_TOLERANCE)

    # Replay the stepping rule on the design's own sums
    runs = runs_of(decisions)
    checks.expect(len(runs) == len(meta["runs"]), "%d searches for %d offsets"
                  % (len(runs), len(meta["runs"])))
    for run, link in zip(runs, meta["runs"]):
        rule = reference.BandCentring(samples, meta["blocks_log2"])
        path = [0]
        for cycle, index, before, after, upper, lower, stopped in run:
            checks.expect(before == rule.centre, "step %d starts at bin %d" % (index, rule.centre))
            rule.upper, rule.lower, rule.count = int(upper), int(lower), rule.blocks
            rule.decide()
            checks.expect(after == rule.centre and bool(stopped) == rule.done,
                          "step %d leaves bin %d%s as the rule does"
                          % (index, rule.centre, " stopped" if rule.done else ""))
            path.append(int(after))
        final = path[-1]
        print("check: carrier at %+.2f bins, centre path %s" % (link["bins"], path))
        checks.expect(bool(run[-1][6]), "search stopped")
        checks.expect(abs(final - link["bins"]) <= 0.5 + 1e-9,
                      "centre %d within half a bin of the carrier" % final)
    finish(checks)


def finish(checks):
    if checks.failures:
        print("check: %d of %d checks failed" % (len(checks.failures), checks.count))
        print("TEST FAILED")
        sys.exit(1)
    print("check: all %d checks passed" % checks.count)
    print("TEST PASSED")
    sys.exit(0)
