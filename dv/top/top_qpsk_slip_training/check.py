# Timing slips in the training word's blocks, with no symbol lost or repeated

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import reference  # noqa: E402
import toptest  # noqa: E402

# Results of the model on the same samples, kept for the slip checks
model = {}


def model_bound(out, meta):
    model.update(reference.chain_ber(out, meta))
    return model


def read_slips(out, matched, record, meta):
    """Clock offset failures and, if the notes and the slip log are there, the lock beat, the
    last beat that slips are judged up to and the slips."""
    failures = toptest.clock_offset_checks(out, matched, record, meta)
    notes = toptest.read_notes(out)
    locked = toptest.note(notes, "lock_beat", failures)
    played = toptest.note(notes, "beats_played", failures)
    slips = toptest.slip_positions(out, meta)
    if slips is None:
        failures.append("no slip log")
    if slips is None or locked is None or played is None:
        return failures, None
    last = played - 2 * framing.SUPERFRAME // meta["symbols_per_beat"]
    return failures, (locked, last, slips)


def lock_checks(out, matched, record, meta, locked, last, slips):
    failures = []

    # Compare the slips in lock with the model's
    if "slip_blocks" in model:
        design = [(block, direction) for block, direction, _ in slips]
        failures += toptest.model_slip_checks(design, model["slip_blocks"], locked, last, meta)

    # One lock to the end, and every beat of it in place
    if len(set(toptest.lock_segments(record).tolist())) != 1:
        failures.append("frame lock lost and found again")
    failures += toptest.partial_superframe_checks(out, record, matched, meta)
    return failures


def training_slip_checks(out, matched, record, meta):
    failures, run = read_slips(out, matched, record, meta)
    if run is None:
        return failures
    locked, last, slips = run

    # Find the slips in lock whose block is centred on the training word
    hits = 0
    received = {index for _, index, _, _ in matched}
    symbols = meta["symbols_per_beat"]
    for block, direction, symbol in slips:
        in_lock = locked <= block < last
        in_word = symbol < framing.TRAINING
        whole = symbol - symbols // 2 <= 0 and symbol + symbols // 2 >= framing.TRAINING
        superframe = int(round(block * symbols * (1 + meta["clock_ppm"] * 1e-6)
                               + meta["start_symbol"])) // framing.SUPERFRAME
        if in_lock and in_word:
            hits += 1
            if superframe not in received:
                failures.append("superframe %d, whose training word slipped, was not received"
                                % superframe)
        print("check: %s slip in block %d, centred on symbol %d%s%s"
              % ("advance" if direction > 0 else "retard", block, symbol,
                 ", in lock" if in_lock else "",
                 (", whole training word" if whole else ", training word") if in_word else ""))
    print("check: %d slips in lock in a training-word block" % hits)
    if not hits:
        failures.append("no timing slip in lock fell in a block of the training word")

    failures += lock_checks(out, matched, record, meta, locked, last, slips)
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], reference=model_bound, extra=training_slip_checks)
