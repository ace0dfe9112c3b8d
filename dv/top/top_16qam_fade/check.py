# Superframes around a fade of a few beats in 16QAM lock, against the reference after the fade

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import reference  # noqa: E402
import toptest  # noqa: E402
import vectors  # noqa: E402


def faded_superframe(out, meta):
    """The transmitted superframe that holds the fade."""
    settings = vectors.read_settings(out)
    symbol = (int(settings["fade_beat"]) * meta["symbols_per_beat"] + meta["start_symbol"])
    return symbol // framing.SUPERFRAME % meta["superframes"]


def after_fade(out, meta):
    """The reference acquiring from the first beat after the fade."""
    settings = vectors.read_settings(out)
    first = int(settings["fade_beat"]) + int(settings["fade_beats"])
    print("check: reference chain from ADC beat %d, the first after the fade" % first)
    return reference.chain_ber(out, meta, first_beat=first)


def fade_checks(out, matched, record, meta):
    failures = []
    notes = toptest.read_notes(out)
    faded = faded_superframe(out, meta)
    for name in ("unlock_beat", "relock_beat", "signal_lost_beat"):
        print("check: %s %s" % (name, notes.get(name, "none")))
    after = [entry for entry in matched if entry[1] > faded]
    print("check: %d superframes received after superframe %d, which holds the fade"
          % (len(after), faded))
    if len(after) < 2:
        failures.append("%d complete superframes after the fade, at least 2 needed" % len(after))
    return failures


if __name__ == "__main__":
    argv = sys.argv[1:]
    out = pathlib.Path(toptest.options(argv, check=True).out)
    _, meta = vectors.load_truth(out)
    faded = faded_superframe(out, meta)
    toptest.check_chain(argv, reference=after_fade, extra=fade_checks,
                        counted=lambda entry: entry[1] != faded)
