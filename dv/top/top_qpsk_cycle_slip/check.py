# Corrupted symbols per forced slip and the slip count

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import slip_damage  # noqa: E402
import toptest  # noqa: E402
from gen import JUMPS  # noqa: E402


def slip_checks(out, matched, record, meta):
    failures = []
    symbols = meta["symbols_per_beat"]
    tx, _ = toptest.vectors.load_truth(out)
    sent = toptest.transmitted_superframes(tx, meta)
    data = framing.symbol_kinds() == framing.KIND_DATA

    # Mark corrupted data symbols per received superframe, by transmitted index
    corrupted = {}
    for start, index, _, _ in matched:
        got = toptest.decoded_bits(record, start, symbols)
        wrong = np.any(got != sent[:, index, :, :2], axis=2) & data[None, :]
        corrupted[index] = wrong

    # Count the symbols each slip corrupts, per polarization
    def training_word_check(superframe, position, count):
        if position < framing.TRAINING and count.max() > 0:
            failures.append("slip inside the training word of superframe %d corrupts %d data "
                            "symbols, none expected" % (superframe, count.max()))

    counted = slip_damage.count_jumps(corrupted, JUMPS, "slip", failures, training_word_check)

    # Allow only noise errors away from the slips
    slip_damage.stray_checks(corrupted, counted, "slip", failures)

    # Count every slip with its size on each output, since the jumps turn both polarizations
    notes = toptest.read_notes(out)
    expected = 2 * sum(abs(quarters) for _, _, quarters in JUMPS)
    slips = toptest.note(notes, "fsync_slip_count", failures)
    irq = toptest.note(notes, "irq_status", failures)
    if slips is not None:
        print("check: FSYNC_SLIP_COUNT %d, %d quarter turns over both outputs" % (slips, expected))
        if slips != expected:
            failures.append("FSYNC_SLIP_COUNT %d, expected %d" % (slips, expected))
    if irq is not None and not irq >> 5 & 1:
        failures.append("IRQ_STATUS %03x without cycle_slip" % irq)
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], extra=slip_checks)
