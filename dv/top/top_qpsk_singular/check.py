# Re-seeds and superframes after both outputs sat on one polarization

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402


def singular_checks(out, matched, record, meta):
    failures = []
    notes = toptest.read_notes(out)
    merging = toptest.note(notes, "count_at_merging", failures)
    parting = toptest.note(notes, "count_at_parting", failures)
    at_lock = toptest.note(notes, "count_at_lock", failures)
    at_end = toptest.note(notes, "count_at_end", failures)
    if None in (merging, parting, at_lock, at_end):
        return failures
    print("check: MIMO_SINGULARITY_COUNT %d when both polarizations take X, %d when they part,"
          " %d at lock, %d at the end" % (merging, parting, at_lock, at_end))
    if parting <= merging:
        failures.append("no re-seed while both polarizations carried X")
    if at_end != at_lock:
        failures.append("%d re-seeds in lock" % (at_end - at_lock))

    # Both outputs decode their own polarization in every superframe after lock
    if len(matched) < 2:
        failures.append("%d superframes received, at least 2 needed" % len(matched))
    for _, index, wrong, _ in matched:
        if wrong > 16:
            failures.append("superframe %d has %d bit errors" % (index, wrong))
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], extra=singular_checks)
