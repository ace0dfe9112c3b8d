# Every superframe demapped wholly in the mode it was sent in

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import toptest  # noqa: E402
from gen import SWITCH_SUPERFRAME  # noqa: E402

BIT_ERROR_LIMIT = 0.01


def mode_checks(out, matched, record, meta):
    failures = []
    symbols = meta["symbols_per_beat"]
    beats = framing.SUPERFRAME // symbols
    tx, _ = toptest.vectors.load_truth(out)
    sent = toptest.transmitted_superframes(tx, meta)
    data = framing.symbol_kinds() == framing.KIND_DATA

    seen_qam = 0
    for start, index, _, _ in matched:
        qam = index >= SWITCH_SUPERFRAME
        modes = set(record["mode"][start:start + beats].tolist())
        if modes != {int(qam)}:
            failures.append("superframe %d sent in %s reaches the port with modes %s"
                            % (index, "16QAM" if qam else "QPSK", sorted(modes)))
        width = 4 if qam else 2
        got = toptest.decoded_bits(record, start, symbols, width)[:, data]
        rate = float(np.mean(got != sent[:, index, data, :width]))
        print("check: superframe %d, mode port %s, bit error rate %.2e over %d positions"
              % (index, sorted(modes), rate, width))
        if rate > BIT_ERROR_LIMIT:
            failures.append("superframe %d has bit error rate %.3f in %s"
                            % (index, rate, "16QAM" if qam else "QPSK"))
        seen_qam += qam
    if not any(index < SWITCH_SUPERFRAME for _, index, _, _ in matched):
        failures.append("no QPSK superframe received before the switch")
    if seen_qam < 2:
        failures.append("%d 16QAM superframes received, at least 2 needed" % seen_qam)
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], extra=mode_checks)
