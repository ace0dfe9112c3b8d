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

    # Locked at the end, with clean superframes after the burst
    status = toptest.note(notes, "status", failures)
    if status is not None and not status >> 2 & 1:
        failures.append("no frame lock at the end, STATUS %08x" % status)
    burst_superframe = (BURST_FIRST + START_SYMBOL) // framing.SUPERFRAME
    last_burst = (BURST_FIRST + BURST_SYMBOLS + START_SYMBOL) // framing.SUPERFRAME
    after = [entry for entry in matched if entry[1] > last_burst]
    print("check: burst in superframes %d to %d, %d clean superframes received after it"
          % (burst_superframe, last_burst, len(after)))
    if len(after) < 2:
        failures.append("%d superframes received after the burst, at least 2 needed" % len(after))
    for _, index, wrong, _ in matched:
        if not burst_superframe <= index <= last_burst and wrong > 16:
            failures.append("superframe %d away from the burst has %d bit errors"
                            % (index, wrong))
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], extra=saturation_checks)
