# Superframes before and after a soft reset in traffic

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import reference  # noqa: E402
import toptest  # noqa: E402


def reset_checks(out, matched, record, meta):
    failures = []
    notes = toptest.read_notes(out)
    reset_cycle = toptest.note(notes, "soft_reset_cycle", failures)
    if reset_cycle is None:
        return failures
    before = [entry for entry in matched if record["cycle"][entry[0]] < reset_cycle]
    after = [entry for entry in matched if record["cycle"][entry[0]] > reset_cycle]
    print("check: %d superframes before the soft reset, %d after" % (len(before), len(after)))
    if not before:
        failures.append("no complete superframe before the soft reset")
    if len(after) < 2:
        failures.append("%d complete superframes after the soft reset, at least 2 needed"
                        % len(after))
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], reference=reference.chain_ber, extra=reset_checks)
