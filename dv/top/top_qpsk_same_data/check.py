# Acquisition and re-seeds with the same data on both polarizations

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import reference  # noqa: E402
import toptest  # noqa: E402
from gen import LOCK_LIMIT_BEATS  # noqa: E402


def reseed_checks(out, matched, record, meta):
    failures = []
    notes = toptest.read_notes(out)
    at_track = notes.get("singularity_count_at_track", [])
    at_end = toptest.note(notes, "singularity_count_at_end", failures)
    print("check: MIMO_SINGULARITY_COUNT %s at the track step entries, %s at the end"
          % (", ".join(map(str, at_track)) or "none", at_end))
    if at_end is None:
        return failures
    if not at_track:
        failures.append("no MIMO_SINGULARITY_COUNT at a track step entry to compare with the end")
    elif at_end != at_track[-1]:
        failures.append("%d re-seeds in the last lock, MIMO_SINGULARITY_COUNT %d at its entry and "
                        "%d at the end" % (at_end - at_track[-1], at_track[-1], at_end))
    return failures


if __name__ == "__main__":
    toptest.check_acquisition(sys.argv[1:], reference.chain_ber, LOCK_LIMIT_BEATS,
                              extra=reseed_checks)
