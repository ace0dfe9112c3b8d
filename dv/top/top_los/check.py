# Superframes before a loss of signal and after its return

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402


def loss_checks(out, matched, record, meta, errors_per_superframe=16):
    failures = []
    notes = toptest.read_notes(out)
    lost = toptest.note(notes, "signal_lost_cycle", failures)
    back = toptest.note(notes, "signal_back_cycle", failures)
    if lost is None or back is None:
        return failures
    cycles = record["cycle"]
    idle = [cycle for cycle in cycles if lost <= cycle <= back]
    if idle:
        failures.append("%d LLR beats while the signal was lost" % len(idle))
    before = [entry for entry in matched if cycles[entry[0]] < lost]
    after = [entry for entry in matched if cycles[entry[0]] > back]
    print("check: %d superframes before the loss, %d after the return" % (len(before), len(after)))
    if not before:
        failures.append("no complete superframe before the loss of signal")
    if len(after) < 2:
        failures.append("%d complete superframes after the return, at least 2 needed" % len(after))
    for _, index, wrong, _ in matched:
        if wrong > errors_per_superframe:
            failures.append("superframe %d has %d bit errors" % (index, wrong))
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], extra=loss_checks)
