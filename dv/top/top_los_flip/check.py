# Superframes around a loss of signal and the centre on both sides of it

import importlib.util
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

HERE = pathlib.Path(__file__).resolve().parent
SPEC = importlib.util.spec_from_file_location("los_check", HERE.parent / "top_los" / "check.py")
LOS_CHECK = importlib.util.module_from_spec(SPEC)
SPEC.loader.exec_module(LOS_CHECK)

CENTRING_STEP = 7


def flip_checks(out, matched, record, meta):
    failures = LOS_CHECK.loss_checks(out, matched, record, meta)
    notes = toptest.read_notes(out)
    first = toptest.note(notes, "centre_first", failures)
    back = toptest.note(notes, "centre_return", failures)
    step = toptest.note(notes, "return_step", failures)
    bins = meta["freq_offset_hz"] * 4 * meta["symbols_per_beat"] / (2 * meta["symbol_rate"])
    print("check: carrier at %+.2f bins before the loss and %+.2f after, centre %s and %s, step %s"
          " after the return" % (bins, -bins, first, back, step))
    if step is not None and step != CENTRING_STEP:
        failures.append("the return starts in step %d, not the centring step" % step)
    # The frequency handover moves the centre only three quarters of a bin off the carrier
    if first is not None and abs(first - bins) > 0.75:
        failures.append("centre %d before the loss, carrier at %+.2f bins" % (first, bins))
    if back is not None and abs(back + bins) > 0.75:
        failures.append("centre %d after the return, carrier at %+.2f bins" % (back, -bins))
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], extra=flip_checks)
