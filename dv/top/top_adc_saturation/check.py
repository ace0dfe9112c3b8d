# Clip counts, framing and errors around an ADC saturation burst

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import toptest  # noqa: E402
import vectors  # noqa: E402
from gen import BURST_FIRST, BURST_SYMBOLS, START_SYMBOL  # noqa: E402

LANES = ("xi", "xq", "yi", "yq")


def saturation_checks(out, matched, record, meta):
    failures = []
    notes = toptest.read_notes(out)

    # Clip counters against the rail samples of every beat played
    symbols = meta["symbols_per_beat"]
    adc = vectors.read_adc(out / "adc.hex", 2 * symbols)
    played = toptest.note(notes, "beats_played", failures)
    if played is not None:
        taken = adc[:, :played * 2 * symbols]
        rails = np.minimum(np.sum((taken == -128) | (taken == 127), axis=1), 65535)
        for lane, name in enumerate(LANES):
            count = toptest.note(notes, "clip_count_" + name, failures)
            if count is not None and count != rails[lane]:
                failures.append("FE_CLIP_COUNT_%s %d, the file has %d rail samples"
                                % (name.upper(), count, rails[lane]))
        print("check: rail samples per lane %s" % rails.tolist())

    # Locked at the end, with clean superframes in the lock after the burst
    status = toptest.note(notes, "status", failures)
    if status is not None and not status >> 2 & 1:
        failures.append("no frame lock at the end, STATUS %08x" % status)
    burst_segment = corrupted_segment(out, record, meta)
    segments = toptest.lock_segments(record)
    clean = [entry for entry in matched if segments[entry[0]] > burst_segment]
    print("check: %d superframes received in a lock after the burst" % len(clean))
    if len(clean) < 2:
        failures.append("%d superframes received in a lock after the burst, at least 2 needed"
                        % len(clean))
    for start, index, wrong, _ in matched:
        if segments[start] != burst_segment and wrong > 16:
            failures.append("superframe %d away from the burst has %d bit errors"
                            % (index, wrong))
    return failures


def corrupted_segment(out, record, meta):
    """Lock segment of the first LLR beat after the burst reached the ADC port."""
    symbols = meta["symbols_per_beat"]
    beat_index, beat_cycle = vectors.read_beat_log(out / "adc_log.txt")
    burst_cycles = beat_cycle[beat_index == BURST_FIRST // symbols]
    if len(burst_cycles) == 0 or len(record["cycle"]) == 0:
        return -1
    later = np.flatnonzero(record["cycle"] >= burst_cycles[0])
    return int(toptest.lock_segments(record)[later[0]]) if len(later) else -1


def may_fail(record, start):
    """Superframes from the burst to the loss of lock that follows it may be corrupted."""
    return toptest.lock_segments(record)[start] == corrupted_segment(OUT, record, META)


if __name__ == "__main__":
    argv = sys.argv[1:]
    OUT = pathlib.Path(toptest.options(argv, check=True).out)
    META = vectors.load_truth(OUT)[1]
    toptest.check_chain(argv, extra=saturation_checks, may_fail=may_fail)
