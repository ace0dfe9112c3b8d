# Pilots split across two blocks after timing slips

import math
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import toptest  # noqa: E402

# Share the model run and the slip checks
training = toptest.load_test_module("top_qpsk_slip_training", "check")

# Samples on each side of a pilot that the estimated block edges must pass, because the block
# positions of *Dispersion compensation* leave out the front end's filter delay and tau
EDGE_MARGIN = 8


def swept_phases(in_lock, last, samples, pilot_beats):
    """Block-edge phases held for a pilot spacing or more, from the net slip count."""
    phases = set()
    net = 0
    for (block, direction), (later, _) in zip(in_lock, in_lock[1:] + [(last, 0)]):
        net += direction
        if later - block > pilot_beats:
            phases.add(net % samples)
    return phases


def edge_distance(block, meta):
    """Signed samples from the pilot nearest to the start of a block to that start."""
    samples = 2 * meta["symbols_per_beat"]
    spacing = 2 * framing.PILOT_SPACING
    edge = ((block * samples - samples // 2) * (1 + meta["clock_ppm"] * 1e-6)
            + meta["timing_offset"] + 2 * meta["start_symbol"])
    return (edge + spacing / 2) % spacing - spacing / 2


def pilot_edge_checks(out, matched, record, meta):
    failures, run = training.read_slips(out, matched, record, meta)
    if run is None:
        return failures
    locked, last, slips = run

    symbols = meta["symbols_per_beat"]
    samples = 2 * symbols
    in_lock = [(block, direction) for block, direction, _ in slips if locked <= block < last]
    print("check: %d slips in lock" % len(in_lock))
    if not in_lock:
        failures.append("no timing slip in lock")

    if symbols < framing.PILOT_SPACING:
        # Each slip moves the block edges one sample along the symbol stream. Pilots keep one
        # place in the blocks, so once the net slip count has taken S values, for one of them a
        # pilot's two samples sit in two blocks.
        phases = swept_phases(in_lock, last, samples, framing.PILOT_SPACING // symbols)
        print("check: %d of %d block-edge phases held for a pilot spacing or more"
              % (len(phases), samples))
        if len(phases) < samples:
            failures.append("the block edges took %d of the %d sample phases in lock"
                            % (len(phases), samples))
    else:
        # Two pilots sit in every block, and sweeping all 128 phases takes 128 slips. The
        # generator places a block edge on a pilot halfway through the lock instead, so the
        # edges must pass that pilot with a margin on each side.
        distances = [edge_distance(block, meta) for block in range(locked, last)]
        straddles = [block for block, distance in zip(range(locked, last), distances)
                     if abs(distance) <= 1]
        print("check: block starts from %.1f to %.1f samples after the nearest pilot in lock"
              % (distances[0], distances[-1]))

        # Unwrap the distances over the pilot spacing and look for a pilot inside the sweep
        spacing = 2 * framing.PILOT_SPACING
        unwrapped = [distances[0]]
        for previous, distance in zip(distances, distances[1:]):
            step = (distance - previous + spacing / 2) % spacing - spacing / 2
            unwrapped.append(unwrapped[-1] + step)
        low = math.ceil((min(unwrapped) + EDGE_MARGIN) / spacing)
        high = math.floor((max(unwrapped) - EDGE_MARGIN) / spacing)
        if low > high:
            failures.append("the block edges passed no pilot with %d samples on each side"
                            % EDGE_MARGIN)
        received = {index for _, index, _, _ in matched}
        split = set()
        for block in straddles:
            superframe = int(block * symbols * (1 + meta["clock_ppm"] * 1e-6)
                             + meta["start_symbol"]) // framing.SUPERFRAME
            if superframe in received:
                split.add(superframe)
        print("check: %d blocks in lock begin within a sample of a pilot, in received"
              " superframes %s" % (len(straddles), sorted(split)))
        if not split:
            failures.append("no received superframe holds a block edge on a pilot")

    failures += training.lock_checks(out, matched, record, meta, locked, last, slips)
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], reference=training.model_bound, extra=pilot_edge_checks)
