# Gearbox overflow in 16QAM, re-acquisition and RDE on a fresh estimate

import importlib.util
import math
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

# Load the QPSK overflow checks under a name of their own
path = pathlib.Path(__file__).resolve().parent.parent / "top_qpsk_overflow" / "check.py"
spec = importlib.util.spec_from_file_location("qpsk_overflow_check", path)
qpsk_overflow_check = importlib.util.module_from_spec(spec)
spec.loader.exec_module(qpsk_overflow_check)

# A lost or repeated symbol misplaces the rest of its superframe, half of whose bits then err,
# while 16QAM at 20 dB leaves a few errors per superframe. A superframe (64,008 data bits) may
# therefore hold 1 % of its bits in errors, and so may a part of one at a lock's edge (at least
# 16).
CLEAN_RATE = 0.01
CLEAN_ERRORS = 640

# Below the 2.3 dB of the mildest estimate taken on misaligned or noise-only pilots. The
# first estimate after a lock is taken on CMA and lies up to about 1 dB above one on RDE.
OFFSET_MARGIN_DB = 2.0


def ring_checks(out, matched, record, meta):
    failures = qpsk_overflow_check.overflow_checks(out, matched, record, meta, CLEAN_ERRORS, 16,
                                                   CLEAN_RATE)
    notes = toptest.read_notes(out)
    relocks = notes.get("relock_beat", [])
    starts = notes.get("rde_beat", [])
    before = notes.get("offset_before", [])
    after = notes.get("offset_after", [])
    print("check: RDE started after %d of %d locks, ring offsets before the overflows %s, "
          "after each lock %s" % (len(starts), len(relocks) + 1, before, after))
    if len(starts) != len(relocks) + 1:
        failures.append("RDE started after %d of %d locks" % (len(starts), len(relocks) + 1))

    # Compare the fresh estimate with the one before the overflow
    for number, (old, new) in enumerate(zip(before, after[1:]), 1):
        if old <= 0 or new <= 0:
            failures.append("overflow %d: ring offset %d before, %d after" % (number, old, new))
            continue
        apart = 10 * math.log10(new / old)
        print("check: overflow %d, ring offset %d before and %d after, %.2f dB apart"
              % (number, old, new, apart))
        if abs(apart) > OFFSET_MARGIN_DB:
            failures.append("overflow %d: ring offset %d after, %.2f dB from %d before"
                            % (number, new, apart, old))
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], extra=ring_checks)
