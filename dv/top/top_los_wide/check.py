# Superframes around a loss of signal whose return restarts the centre search far from zero

import importlib.util
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

HERE = pathlib.Path(__file__).resolve().parent
SPEC = importlib.util.spec_from_file_location("flip_check",
                                              HERE.parent / "top_los_flip" / "check.py")
FLIP_CHECK = importlib.util.module_from_spec(SPEC)
SPEC.loader.exec_module(FLIP_CHECK)


def wide_checks(out, matched, record, meta):
    failures = FLIP_CHECK.flip_checks(out, matched, record, meta)
    first = toptest.read_notes(out).get("centre_first", [None])[-1]

    # Require the jump that the restart makes, or the test covers nothing new
    if first is not None and abs(first) < 2:
        failures.append("centre %d before the loss, so the restart moved it by at most one bin"
                        % first)
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], extra=wide_checks)
