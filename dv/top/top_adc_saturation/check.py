# Clip counts, framing and errors around an ADC saturation burst

import functools
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import toptest  # noqa: E402
import vectors  # noqa: E402
from gen import BURST_FIRST, BURST_SYMBOLS, START_SYMBOL  # noqa: E402

LANES = ("xi", "xq", "yi", "yq")
CLEAN_ERRORS = 16

# Pilot error window at its reset values (LOL_WINDOW, both polarizations counted)
LOL_WINDOW = 1024
PILOTS_PER_SUPERFRAME = 2 * 127


def burst_superframes():
    """Transmitted superframes that hold the first and the last symbol of the burst."""
    first = (BURST_FIRST + START_SYMBOL) // framing.SUPERFRAME
    last = (BURST_FIRST + BURST_SYMBOLS - 1 + START_SYMBOL) // framing.SUPERFRAME
    return first, last


def settle_superframes():
    """Superframes after the burst that may be corrupted or missing.

    A chain that does not ride through the burst must drop lock at the end of
    the pilot window that sees its errors. That can be the window after the one
    holding the burst, so two windows are allowed.
    """
    return math.ceil(2 * LOL_WINDOW / PILOTS_PER_SUPERFRAME)


def recover_superframes(lock_beat, symbols):
    """Superframes after the burst by which clean traffic must be back.

    The settle stretch, then a relock no longer than the cold acquisition at the
    start of the file, then one superframe to the first complete one.
    """
    relock = math.ceil(lock_beat * symbols / framing.SUPERFRAME)
    return settle_superframes() + relock + 1


def adc_cycle_of_superframe(out, meta, index):
    """Cycle in which the ADC beat holding symbol 0 of transmitted superframe index was taken."""
    beat_index, beat_cycle = vectors.read_beat_log(out / "adc_log.txt")
    stream = index * framing.SUPERFRAME - meta["start_symbol"]
    cycles = beat_cycle[beat_index == stream // meta["symbols_per_beat"]]
    return int(cycles[0]) if len(cycles) else None


def rail_checks(out, meta, notes):
    """Clip counters against the rail samples of every beat played."""
    failures = []
    symbols = meta["symbols_per_beat"]
    adc = vectors.read_adc(out / "adc.hex", 2 * symbols)
    played = toptest.note(notes, "beats_played", failures)
    if played is None:
        return failures
    taken = adc[:, :played * 2 * symbols]
    rails = np.minimum(np.sum((taken == -128) | (taken == 127), axis=1), 65535)
    print("check: rail samples per lane %s" % rails.tolist())
    for lane, name in enumerate(LANES):
        count = toptest.note(notes, "clip_count_" + name, failures)
        if count is not None and count != rails[lane]:
            failures.append("FE_CLIP_COUNT_%s %d, the file has %d rail samples"
                            % (name.upper(), count, rails[lane]))
    return failures


def saturation_checks(out, matched, record, meta):
    notes = toptest.read_notes(out)
    failures = rail_checks(out, meta, notes)

    # Locked at the end
    status = toptest.note(notes, "status", failures)
    if status is not None and not status >> 2 & 1:
        failures.append("no frame lock at the end, STATUS %08x" % status)

    # Distances from the burst
    lock_beat = toptest.note(notes, "lock_beat", failures)
    if lock_beat is None:
        return failures
    first, last = burst_superframes()
    settle = settle_superframes()
    recover = recover_superframes(lock_beat, meta["symbols_per_beat"])
    print("check: burst in superframes %d to %d, corrupted or missing superframes allowed "
          "through %d, clean traffic due by %d" % (first, last, last + settle, last + recover))

    # Leave room in the file to judge the recovery
    received_last = meta["superframes"] - 1
    if last + recover + 1 > received_last:
        failures.append("the file ends at superframe %d, too early to see clean traffic by "
                        "superframe %d" % (received_last, last + recover))

    # Clean superframes before the burst and past the settle stretch, in any lock
    segments = toptest.lock_segments(record)
    clean_after = []
    for start, index, wrong, _ in matched:
        if first <= index <= last + settle:
            print("check: superframe %d, %d past the burst in lock %d, %d bit errors, inside "
                  "the settle stretch" % (index, index - last, segments[start], wrong))
            if index > last and wrong <= CLEAN_ERRORS:
                clean_after.append(index)
            continue
        after = index > last
        if wrong > CLEAN_ERRORS:
            failures.append("superframe %d, %d %s the burst, has %d bit errors"
                            % (index, index - last if after else first - index,
                               "after" if after else "before", wrong))
        elif after:
            clean_after.append(index)

    # Clean again soon, and without a gap to the end
    print("check: %d clean superframes after the burst, first %s"
          % (len(clean_after), clean_after[0] if clean_after else "none"))
    if len(clean_after) < 2:
        failures.append("%d clean superframes after the burst, at least 2 needed"
                        % len(clean_after))
    elif clean_after[0] > last + recover:
        failures.append("first clean superframe after the burst is %d, due by %d"
                        % (clean_after[0], last + recover))
    else:
        due = range(max(clean_after[0], last + settle + 1), received_last + 1)
        missing = sorted(set(due) - set(clean_after))
        if missing:
            failures.append("superframes %s after the settle stretch not received clean"
                            % missing)
    return failures


@functools.lru_cache(maxsize=None)
def may_fail_cycles():
    """LLR port cycles from the ADC beat of the first burst superframe to the latency bound
    after the last superframe of the settle stretch, or None."""
    first, last = burst_superframes()
    begin = adc_cycle_of_superframe(OUT, META, first)
    end = adc_cycle_of_superframe(OUT, META, last + settle_superframes())
    if begin is None or end is None:
        return None
    ahead = toptest.CPR_LOOK_AHEAD + toptest.FSYNC_LOOK_AHEAD[META["symbols_per_beat"]]
    return begin, end + toptest.LATENCY_CYCLES + 2 * ahead


def may_fail(record, start):
    """A superframe may match none when it started at the LLR port inside may_fail_cycles."""
    window = may_fail_cycles()
    return window is not None and window[0] <= record["cycle"][start] <= window[1]


if __name__ == "__main__":
    argv = sys.argv[1:]
    OUT = pathlib.Path(toptest.options(argv, check=True).out)
    META = vectors.load_truth(OUT)[1]
    toptest.check_chain(argv, extra=saturation_checks, may_fail=may_fail)
