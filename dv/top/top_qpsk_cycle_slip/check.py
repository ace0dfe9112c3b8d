# Corrupted symbols per forced slip and the slip count

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import toptest  # noqa: E402
from gen import JUMPS  # noqa: E402

CORRUPTED_PER_SLIP = 128
WINDOW = 2048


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
    counted = np.zeros(2, dtype=int)
    for superframe, position, quarters in JUMPS:
        following = superframe + 1
        if superframe not in corrupted or following not in corrupted:
            failures.append("superframes %d and %d around the slip were not both received"
                            % (superframe, following))
            continue
        joined = np.concatenate((corrupted[superframe], corrupted[following]), axis=1)
        count = joined[:, position:position + WINDOW].sum(axis=1)
        counted += count
        print("check: slip of %d quarter turns at symbol %d of superframe %d corrupts %s symbols"
              % (quarters, position, superframe, count.tolist()))
        if count.max() > CORRUPTED_PER_SLIP:
            failures.append("slip at superframe %d symbol %d corrupts %d symbols, at most %d"
                            % (superframe, position, count.max(), CORRUPTED_PER_SLIP))
        if position < framing.TRAINING and count.max() > 0:
            failures.append("slip inside the training word of superframe %d corrupts %d data "
                            "symbols, none expected" % (superframe, count.max()))

    # Allow only noise errors away from the slips
    total = sum(wrong.sum(axis=1) for wrong in corrupted.values()) if corrupted else np.zeros(2)
    stray = int(np.max(total - counted)) if corrupted else 0
    print("check: %d corrupted symbols away from the slips" % stray)
    if stray > 4 * len(corrupted):
        failures.append("%d corrupted symbols away from the slips" % stray)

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
