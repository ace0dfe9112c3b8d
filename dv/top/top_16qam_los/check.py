# Superframes before a 16QAM loss of signal and after its return, and RDE on a fresh estimate

import importlib.util
import math
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

# Load the QPSK loss checks under a name of their own
path = pathlib.Path(__file__).resolve().parent.parent / "top_los" / "check.py"
spec = importlib.util.spec_from_file_location("qpsk_loss_check", path)
qpsk_loss_check = importlib.util.module_from_spec(spec)
spec.loader.exec_module(qpsk_loss_check)

# A lost or repeated symbol misplaces the rest of its superframe, half of whose bits then err,
# while 16QAM at 20 dB leaves a few errors per superframe. A superframe (64,008 data bits) may
# therefore hold 1 % of its bits in errors.
CLEAN_ERRORS = 640

# Below the 2.3 dB of the mildest estimate taken on misaligned or noise-only pilots. The
# first estimate after a lock is taken on CMA and lies up to about 1 dB above one on RDE.
OFFSET_MARGIN_DB = 2.0


def ring_checks(out, matched, record, meta):
    failures = qpsk_loss_check.loss_checks(out, matched, record, meta, CLEAN_ERRORS)
    notes = toptest.read_notes(out)
    before = toptest.note(notes, "offset_before", failures)
    after = toptest.note(notes, "offset_after", failures)
    if before is None or after is None:
        return failures
    if before <= 0 or after <= 0:
        failures.append("ring offset %d before the loss, %d after the return" % (before, after))
        return failures
    apart = 10 * math.log10(after / before)
    print("check: ring offset %d before the loss, %d after the return, %.2f dB apart"
          % (before, after, apart))
    if abs(apart) > OFFSET_MARGIN_DB:
        failures.append("ring offset %d after the return, %.2f dB from %d before"
                        % (after, apart, before))
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], extra=ring_checks)
