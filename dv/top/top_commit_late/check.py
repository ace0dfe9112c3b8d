# Mode at the LLR port switching exactly at the superframes of the late and early commits

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import toptest  # noqa: E402
from gen import QAM_SUPERFRAME, QPSK_SUPERFRAME  # noqa: E402

# Bound each superframe by the Gray bit error rate at this many dB below the link, which
# leaves room for the chain's implementation loss in 16QAM
MARGIN_DB = 5.0
TAIL = 1e-6


def commit_checks(out, matched, record, meta):
    failures = []
    notes = toptest.read_notes(out)
    for name in ("late_commit", "early_commit"):
        after = toptest.note(notes, name + "_after_tag", failures)
        tag = toptest.note(notes, name + "_tag", failures)
        if after is not None and tag is not None:
            print("check: %s %d cycles after the tag changed to input beat %d"
                  % (name.replace("_", " "), after, tag & 0xFFFF))

    # Every superframe wholly in the mode it was sent in
    symbols = meta["symbols_per_beat"]
    beats = framing.SUPERFRAME // symbols
    tx, _ = toptest.vectors.load_truth(out)
    sent = toptest.transmitted_superframes(tx, meta)
    data = framing.symbol_kinds() == framing.KIND_DATA
    received = set()
    for start, index, _, _ in matched:
        qam = QAM_SUPERFRAME <= index < QPSK_SUPERFRAME
        mode = "16qam" if qam else "qpsk"
        width = 4 if qam else 2
        modes = sorted(set(record["mode"][start:start + beats].tolist()))
        got = toptest.decoded_bits(record, start, symbols, width)[:, data]
        wrong = int(np.sum(got != sent[:, index, data, :width]))
        bound = toptest.gray_ber(mode, meta["snr_db"] - MARGIN_DB)
        allowed = toptest.poisson_upper(bound * got.size, TAIL)
        print("check: superframe %d sent in %s, mode port %s, %d bit errors in %d bits (%.2e), "
              "%d allowed" % (index, mode, modes, wrong, got.size, wrong / got.size, allowed))
        if modes != [int(qam)]:
            failures.append("superframe %d sent in %s reaches the port with modes %s"
                            % (index, mode, modes))
        if wrong > allowed:
            failures.append("superframe %d has %d bit errors in %s, %d allowed"
                            % (index, wrong, mode, allowed))
        received.add(index)

    # Require the superframes on both sides of each switch
    for index in (QAM_SUPERFRAME - 1, QAM_SUPERFRAME, QAM_SUPERFRAME + 1, QAM_SUPERFRAME + 2,
                  QPSK_SUPERFRAME - 1, QPSK_SUPERFRAME):
        if index not in received:
            failures.append("superframe %d, next to a switch, not received whole" % index)
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], extra=commit_checks)
