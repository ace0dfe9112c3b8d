# Burst damage and slip count

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "perf"))
import framing  # noqa: E402
import slip_damage  # noqa: E402
import slip_truth  # noqa: E402
import toptest  # noqa: E402
from gen import PLACEMENT, bursts  # noqa: E402


def burst_checks(out, matched, record, meta):
    failures = []
    symbols = meta["symbols_per_beat"]
    placed = bursts(PLACEMENT[symbols][0])
    tx, _ = toptest.vectors.load_truth(out)
    sent = toptest.transmitted_superframes(tx, meta)
    data = framing.symbol_kinds() == framing.KIND_DATA

    # Mark corrupted data symbols
    corrupted = {}
    for start, index, _, _ in matched:
        got = toptest.decoded_bits(record, start, symbols, 4)
        corrupted[index] = np.any(got != sent[:, index], axis=2) & data[None, :]
    print("check: corrupted data symbols per received superframe (X, Y): %s"
          % ", ".join("%d: %s" % (index, wrong.sum(axis=1).tolist())
                      for index, wrong in sorted(corrupted.items())))

    # Count each burst's symbols
    counted = slip_damage.count_jumps(corrupted, placed, "burst", failures)

    # Bound the stray errors
    slip_damage.stray_checks(corrupted, counted, "burst", failures)

    # Check the slip count
    notes = toptest.read_notes(out)
    expected = 2 * sum(abs(quarters) for _, _, quarters in placed)
    slips = toptest.note(notes, "fsync_slip_count", failures)
    at_lock = toptest.note(notes, "fsync_slip_count_at_lock", failures)
    if slips is not None and at_lock is not None:
        print("check: FSYNC_SLIP_COUNT rose by %d after lock, %d quarter turns over both outputs"
              % (slips - at_lock, expected))
        if slips - at_lock != expected:
            failures.append("FSYNC_SLIP_COUNT rose by %d after lock, expected %d"
                            % (slips - at_lock, expected))

    # Compare the count with the slips of carrier recovery's output
    lock_cycle = toptest.note(notes, "lock_cycle", failures)
    if lock_cycle is None:
        return failures
    truth = slip_truth.evaluate(out, notes, matched, record, meta, tx, lock_cycle, symbols,
                                say=lambda text: print("check: " + text))
    print("check: %d real slips, %d counted, %d invented, %d between-pilot excursions"
          % (truth["real_slips"], truth["counted_slips"], truth["invented_slips"],
             truth["between_pilot_excursions"]))
    if slips is not None and at_lock is not None and truth["counted_slips"] != slips - at_lock:
        failures.append("the count changes noted add up to %d, FSYNC_SLIP_COUNT rose by %d"
                        % (truth["counted_slips"], slips - at_lock))
    failures += truth["problems"]
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], extra=burst_checks)
