# Pilots split across two blocks after timing slips

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import toptest  # noqa: E402


def pilot_edge_checks(out, matched, record, meta):
    failures = toptest.clock_offset_checks(out, matched, record, meta)
    notes = toptest.read_notes(out)
    locked = toptest.note(notes, "lock_beat", failures)
    played = toptest.note(notes, "beats_played", failures)
    slips = toptest.slip_positions(out, meta)
    if slips is None:
        failures.append("no slip log")
        return failures
    if locked is None or played is None:
        return failures

    # Each slip moves the block edges one sample along the symbol stream. Pilots
    # keep one place in the blocks at P = 16, so once the net slip count in lock
    # has taken S values, for one of them a pilot's two samples sit in two blocks.
    symbols = meta["symbols_per_beat"]
    samples = 2 * symbols
    pilot_beats = framing.PILOT_SPACING // symbols
    last = played - 2 * framing.SUPERFRAME // symbols
    in_lock = [(block, direction) for block, direction, _ in slips if locked <= block < last]
    phases = set()
    net = 0
    for (block, direction), (later, _) in zip(in_lock, in_lock[1:] + [(last, 0)]):
        net += direction
        if later - block > pilot_beats:
            phases.add(net % samples)
    print("check: %d slips in lock, %d of %d block-edge phases held for a pilot spacing or more"
          % (len(in_lock), len(phases), samples))
    if len(phases) < samples:
        failures.append("the block edges took %d of the %d sample phases in lock"
                        % (len(phases), samples))

    # One lock to the end, and every beat of it in place
    if len(set(toptest.lock_segments(record).tolist())) != 1:
        failures.append("frame lock lost and found again")
    failures += toptest.partial_superframe_checks(out, record, matched, meta)
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], extra=pilot_edge_checks)
