# LLR output identical with and without capture, and the captured ADC beats

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402
import vectors  # noqa: E402

LANES = 4


def capture_checks(out, matched, record, meta):
    failures = []

    # Same LLR beats, cycle for cycle, as the chain that never captures
    plain = (out / "plain_llr.txt").read_text().splitlines()
    captured = (out / "llr.txt").read_text().splitlines()
    print("check: %d LLR beats with capture, %d without" % (len(captured), len(plain)))
    if not plain:
        failures.append("no LLR beat from the chain without capture")
    if plain != captured:
        differing = [index for index, (a, b) in enumerate(zip(plain, captured)) if a != b]
        first = differing[0] if differing else min(len(plain), len(captured))
        failures.append("LLR output differs from the run without capture from beat %d "
                        "(%d and %d beats)" % (first, len(captured), len(plain)))

    # Each ADC capture holds consecutive beats of the sample file
    notes = toptest.read_notes(out)
    symbols = meta["symbols_per_beat"]
    lane_bytes = 2 * symbols
    beats = vectors.read_adc(out / "adc.hex", lane_bytes)
    file_beats = [beats[:, index * lane_bytes:(index + 1) * lane_bytes].astype("uint8").tobytes()
                  for index in range(beats.shape[1] // lane_bytes)]
    split = [[line[lane * lane_bytes:(lane + 1) * lane_bytes] for lane in range(LANES)]
             for line in file_beats]

    # The lane order in a beat is not given, so try both ends for XI
    orders = {"XI in the low bits": (0, 1, 2, 3), "XI in the high bits": (3, 2, 1, 0)}
    arranged = {name: [b"".join(lanes[lane] for lane in order) for lanes in split]
                for name, order in orders.items()}
    for number in range(toptest.note(notes, "captures", failures) or 0):
        if notes.get("capture_tap_%d" % number, [None])[-1] != 0:
            continue
        image = toptest.read_capture(out, number)
        beat_bytes = LANES * lane_bytes
        got = [image[index:index + beat_bytes] for index in range(0, len(image), beat_bytes)]
        found = None
        for name, lanes_in_file in arranged.items():
            if got and got[0] in lanes_in_file:
                first = lanes_in_file.index(got[0])
                if lanes_in_file[first:first + len(got)] == got:
                    found = (name, first)
                    break
        if found is None:
            failures.append("capture %d (%d beats) is not a run of consecutive ADC beats"
                            % (number, len(got)))
        else:
            print("check: capture %d holds ADC beats %d to %d, %s"
                  % (number, found[1], found[1] + len(got) - 1, found[0]))
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], extra=capture_checks)
