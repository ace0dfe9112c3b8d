# Superframes around a hard and a soft reset in lock

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402


def reset_checks(out, matched, record, meta):
    failures = []
    notes = toptest.read_notes(out)
    marks = [toptest.note(notes, name, failures)
             for name in ("hard_reset_cycle", "hard_release_cycle", "soft_reset_cycle",
                          "soft_release_cycle")]
    if None in marks:
        return failures
    cycles = record["cycle"]
    segments = toptest.lock_segments(record)

    # Nothing at the port from each reset to its release, and a clean lock in each stretch
    for first, last, name in ((marks[0], marks[1], "hard"), (marks[2], marks[3], "soft")):
        inside = [cycle for cycle in cycles if first <= cycle <= last]
        if inside:
            failures.append("%d LLR beats during the %s reset" % (len(inside), name))
    stretches = ((0, marks[0], "before the hard reset"), (marks[1], marks[2], "between the resets"),
                 (marks[3], 1 << 62, "after the soft reset"))
    for first, last, name in stretches:
        held = [entry for entry in matched if first < cycles[entry[0]] < last]
        locks = {int(segments[index]) for index in range(len(cycles)) if first < cycles[index] < last}
        print("check: %d superframes and %d locks %s" % (len(held), len(locks), name))
        if len(held) < 2:
            failures.append("%d superframes %s, at least 2 needed" % (len(held), name))
        if len(locks) != 1:
            failures.append("%d locks %s, 1 expected" % (len(locks), name))
    for _, index, wrong, _ in matched:
        if wrong > 16:
            failures.append("superframe %d has %d bit errors" % (index, wrong))
    failures += toptest.partial_superframe_checks(out, record, matched, meta)
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], extra=reset_checks)
