# Every LLR around both commits bit-exact against the frame and demapper models

import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE.parents[1] / "unit" / "fsync_model"))
sys.path.insert(0, str(HERE.parents[1] / "unit" / "llr_model"))
import frame_model as fm  # noqa: E402
import framing  # noqa: E402
import llr_model as lm  # noqa: E402
import toptest  # noqa: E402
from gen import SWITCH_SUPERFRAME  # noqa: E402

ERRORS_PER_SUPERFRAME = 16
DETECT_THRESHOLD = 48
SLOT_MARGIN = 8


def read_input(path, symbols):
    """Steps of the frame synchronizer: cycle, tag, flags (2, symbols), re and im (2, symbols)."""
    beats = []
    for line in path.read_text().splitlines():
        cycle, tag, flags, value = line.split()
        re, im = fm.from_hex_symbols(int(value, 16), symbols)
        bits = int(flags, 16)
        marks = np.zeros((2, symbols), dtype=bool)
        for pol in range(2):
            for block in range(symbols // 8):
                marks[pol, 8 * block] = (bits >> (pol * symbols // 8 + block)) & 1
        beats.append((int(cycle), int(tag, 16), marks, re, im))
    return beats


def read_output(path, symbols):
    """Output beats of the frame synchronizer as dictionaries."""
    beats = []
    for line in path.read_text().splitlines():
        cycle, sf_start, tag, mask, pilot, reference, value = line.split()
        re, im = fm.from_hex_symbols(int(value, 16), symbols)
        reference = int(reference, 16)
        beats.append({
            "cycle": int(cycle), "sf_start": int(sf_start), "tag": int(tag, 16),
            "mask": np.array([(int(mask, 16) >> i) & 1 for i in range(symbols)], dtype=bool),
            "pilot": np.array([(int(pilot, 16) >> i) & 1 for i in range(symbols)], dtype=bool),
            "reference": np.array([[(reference >> (2 * (pol * symbols + i))) & 3
                                    for i in range(symbols)] for pol in range(2)]),
            "re": re, "im": im,
        })
    return beats


def word_starts(re, im, word, low, high):
    """Start positions in low to high where the training word correlates."""
    pattern = np.diff(fm.WORD_Q[word]) % 4
    quadrants = fm.quadrant(re, im)
    starts = []
    for start in range(max(0, low), min(len(re) - fm.WORD, high)):
        difference = np.diff(quadrants[start:start + fm.WORD]) % 4
        if int(np.sum(difference == pattern)) >= DETECT_THRESHOLD:
            starts.append(start)
    return starts


def peak_rotation(re, im, start, word):
    received = fm.quadrant(re[start:start + fm.WORD], im[start:start + fm.WORD])
    return int(np.bincount((received - fm.WORD_Q[word]) % 4, minlength=4).argmax())


def expected_frames(in_re, in_im, in_flags, first_tag_beat, symbols, diff_from, mode_from,
                    failures):
    """Aligned streams from the first tracked superframe on and their model outputs."""
    low = first_tag_beat * symbols
    found = {}
    for pol in range(2):
        for word in range(2):
            span = (low - 16, low + symbols + 16) if word == 0 else (low - 32, low + symbols + 32)
            for start in word_starts(in_re[pol], in_im[pol], word, *span):
                found.setdefault(word, []).append((pol, start))
    all_changes = []
    x_hits = [(pol, start) for pol, start in found.get(0, []) if low <= start < low + symbols]
    if len(x_hits) != 1:
        failures.append("X word found %d times in the input beat of the first superframe start"
                        % len(x_hits))
        return None
    pol_x, start_x = x_hits[0]
    y_hits = [(pol, start) for pol, start in found.get(1, [])
              if pol != pol_x and abs(start - start_x) <= 8]
    if len(y_hits) != 1:
        failures.append("Y word found %d times within 8 symbols of the X word" % len(y_hits))
        return None
    pol_y, start_y = y_hits[0]
    print("check: X word on input %d at %d, Y word on input %d at %d"
          % (pol_x, start_x, pol_y, start_y))

    frames = min((len(in_re[0]) - start_x) // fm.SUPERFRAME,
                 (len(in_re[0]) - start_y) // fm.SUPERFRAME)
    length = frames * fm.SUPERFRAME
    out_re = np.zeros((2, length), dtype=np.int64)
    out_im = np.zeros((2, length), dtype=np.int64)
    for word, (pol, start) in enumerate([(pol_x, start_x), (pol_y, start_y)]):
        # Take the rotation of the candidate, which the word before lock set
        rotations = {peak_rotation(in_re[pol], in_im[pol], start - k * fm.SUPERFRAME, word)
                     for k in (1, 2) if start - k * fm.SUPERFRAME >= 0}
        if len(rotations) != 1:
            failures.append("the peak rotation of word %d differs before tracking: %s"
                            % (word, sorted(rotations)))
            return None
        rotation = rotations.pop()
        re = in_re[pol, start:start + length]
        im = in_im[pol, start:start + length]
        marginal = in_flags[pol, start:start + length]
        u, v = fm.slot_values(re, im, word, marginal)
        offsets, slips, changes = fm.decide(u, v, rotation, fm.marginal_slots(marginal),
                                            pair=fm.paired(symbols))
        all_changes.extend((slot, (offset - previous) % 4) for (slot, offset), previous in
                           zip(changes, [rotation] + [offset for _, offset in changes]))
        late = fm.late_marks(marginal)
        print("check: word %d from rotation %d, model changes %s" % (word, rotation, changes))
        plain_re, plain_im = fm.fsync_output(re, im, word, offsets, diff_from, 0, late)
        qam_re, qam_im = fm.fsync_output(re, im, word, offsets, -1, 1, late)
        switch = mode_from * fm.SUPERFRAME
        out_re[word] = np.concatenate((plain_re[:switch], qam_re[switch:]))
        out_im[word] = np.concatenate((plain_im[:switch], qam_im[switch:]))
    return out_re, out_im, frames, sorted(all_changes)


def exact_checks(out, matched, record, meta):
    failures = []
    symbols = meta["symbols_per_beat"]
    beats_per_frame = fm.SUPERFRAME // symbols
    inputs = read_input(out / "fsync_input.txt", symbols)
    outputs = read_output(out / "fsync_output.txt", symbols)
    commits = [tuple(int(word) for word in line.split())
               for line in (out / "commits.txt").read_text().splitlines()]
    print("check: %d input steps, %d output beats, %d commit requests"
          % (len(inputs), len(outputs), len(commits)))

    # Tracked superframes and the committed ones
    starts = [index for index, beat in enumerate(outputs) if beat["sf_start"]]
    if not starts:
        return ["no superframe start at the frame synchronizer's output"]
    first = starts[0]
    tracked = [index for index in range(first, len(outputs))
               if outputs[index]["mask"].any() or outputs[index]["pilot"].any()]
    if tracked != list(range(first, first + len(tracked))):
        failures.append("an untracked beat follows the first superframe start")
    start_tags = {outputs[index]["tag"]: (index - first) // beats_per_frame for index in starts}
    targets = {}
    for cycle, out_beat, mode, diff in commits:
        if out_beat in start_tags:
            targets[(mode, diff)] = start_tags[out_beat]
            print("check: commit at cycle %d of mode %d, differential %d for tracked superframe %d"
                  % (cycle, mode, diff, start_tags[out_beat]))
    diff_from = targets.get((0, 1))
    mode_from = targets.get((1, 1))
    if diff_from is None or mode_from is None:
        return failures + ["a commit names no superframe start at the output: %s" % commits]
    if not diff_from < mode_from:
        failures.append("the mode commit takes effect before differential decoding")

    # Stream of every input polarization
    in_re = np.concatenate([beat[3] for beat in inputs], axis=1)
    in_im = np.concatenate([beat[4] for beat in inputs], axis=1)
    in_flags = np.concatenate([beat[2] for beat in inputs], axis=1)
    first_tag = outputs[first]["tag"]
    in_beats = [index for index, beat in enumerate(inputs)
                if beat[1] == first_tag and beat[0] < outputs[first]["cycle"]]
    if not in_beats:
        return failures + ["no input beat carries the tag %d of the first superframe start"
                           % first_tag]
    model = expected_frames(in_re, in_im, in_flags, in_beats[-1], symbols, diff_from,
                            mode_from, failures)
    if model is None:
        return failures
    exp_re, exp_im, frames, changes = model

    # Frame synchronizer output, beat by beat
    modes = np.zeros(len(outputs), dtype=np.int64)
    modes[first + mode_from * beats_per_frame:] = 1
    kinds = framing.symbol_kinds()
    compared = {}
    mismatches = 0
    for index in tracked:
        position = (index - first) * symbols
        if position + symbols > frames * fm.SUPERFRAME:
            break
        beat = outputs[index]
        n = np.arange(position, position + symbols) % fm.SUPERFRAME
        window = slice(position, position + symbols)
        wrong = []
        if not np.array_equal(beat["mask"], kinds[n] == framing.KIND_DATA):
            wrong.append("mask")
        if beat["sf_start"] != int(n[0] == 0):
            wrong.append("superframe start")
        if not (np.array_equal(beat["re"], exp_re[:, window])
                and np.array_equal(beat["im"], exp_im[:, window])):
            wrong.append("symbols")
        if wrong:
            mismatches += 1
            if mismatches <= 10:
                failures.append("output beat %d (superframe %d, symbol %d): %s differ from the "
                                "model" % (index, position // fm.SUPERFRAME, n[0],
                                           ", ".join(wrong)))
        frame = position // fm.SUPERFRAME
        compared[frame] = compared.get(frame, 0) + 1
    print("check: frame synchronizer beats compared per tracked superframe %s, %d differ"
          % (compared, mismatches))
    for frame in (diff_from - 1, diff_from, mode_from - 1, mode_from):
        if compared.get(frame, 0) != beats_per_frame:
            failures.append("tracked superframe %d compared on %d of %d beats"
                            % (frame, compared.get(frame, 0), beats_per_frame))

    # Demapper model on the recorded beats
    demapper = lm.Demapper()
    expected_llr = {}
    for index, beat in enumerate(outputs):
        llr = demapper.beat(beat["re"], beat["im"], beat["mask"], beat["pilot"],
                            beat["reference"], beat["sf_start"], int(modes[index]))
        expected_llr[beat["cycle"]] = (index, llr)
    fec_starts = np.flatnonzero(record["sf_start"])
    if len(fec_starts) == 0:
        return failures + ["no superframe start at the LLR port"]
    latency = int(record["cycle"][fec_starts[0]]) - outputs[first]["cycle"]
    print("check: %d cycles from the frame synchronizer's output to the LLR port" % latency)
    llr_compared = np.zeros(len(outputs), dtype=bool)
    wrong_llr = 0
    for number, cycle in enumerate(record["cycle"]):
        entry = expected_llr.get(int(cycle) - latency)
        if entry is None:
            failures.append("LLR beat at cycle %d has no frame synchronizer beat" % cycle)
            break
        index, want = entry
        llr_compared[index] = True
        got = record["llr"][number]
        if int(record["mode"][number]) != modes[index] or not np.array_equal(got, want):
            wrong_llr += 1
            if wrong_llr <= 10:
                bad = np.argwhere(got != want)
                failures.append("LLR beat %d (output beat %d): mode %d, expected %d, %d LLRs differ%s"
                                % (number, index, record["mode"][number], modes[index], len(bad),
                                   "" if len(bad) == 0 else ", first at %s: %d, expected %d"
                                   % (tuple(bad[0]), got[tuple(bad[0])], want[tuple(bad[0])])))
    print("check: %d LLR beats compared, %d differ" % (int(llr_compared.sum()), wrong_llr))

    # Slip count when the port reaches a slot near the end of the model's superframes, where
    # the design has decided the slots a little ahead of the port
    cycles = np.array([beat["cycle"] for beat in outputs])
    counts = [tuple(int(word) for word in line.split())
              for line in (out / "slip_counts.txt").read_text().splitlines()]
    for cycle, count in counts:
        index = int(np.searchsorted(cycles, cycle)) - 1
        print("check: slip count %d at cycle %d, output beat %d (tracked beat %d)"
              % (count, cycle, index, index - first))
    boundary = frames * 128 - 2 * SLOT_MARGIN
    near = [slot for slot, _ in changes if abs(slot - boundary) <= SLOT_MARGIN]
    if near:
        print("check: model changes at slots %s lie too near slot %d to compare the slip count"
              % (near, boundary))
    else:
        at = outputs[first + boundary * fm.SLOT // symbols]["cycle"]
        design = max([count for cycle, count in counts if cycle <= at] + [0])
        want = sum(2 if turn == 2 else 1 for slot, turn in changes if slot <= boundary)
        print("check: slip count %d with the port at slot %d, model %d" % (design, boundary, want))
        if design != want:
            failures.append("slip count %d with the port at slot %d, the model counts %d"
                            % (design, boundary, want))
    for frame in (diff_from - 1, diff_from, mode_from - 1, mode_from):
        span = slice(first + frame * beats_per_frame, first + (frame + 1) * beats_per_frame)
        if not llr_compared[span].all():
            failures.append("LLRs of tracked superframe %d not compared in full" % frame)

    # The mode switch falls where the transmitter switches
    for start, index, _, _ in matched:
        if start == fec_starts[0] + mode_from * beats_per_frame and index != SWITCH_SUPERFRAME:
            failures.append("16QAM committed for transmitted superframe %d, sent from %d"
                            % (index, SWITCH_SUPERFRAME))
    return failures


def decoded_ways(out):
    """The transmitted bits as decoded without and with differential decoding."""
    tx, meta = toptest.vectors.load_truth(out)
    plain = toptest.transmitted_superframes(tx, meta)
    kinds = framing.symbol_kinds()
    differential = np.empty_like(plain)
    for pol in range(2):
        for index in range(meta["superframes"]):
            differential[pol, index] = framing.differential_decode(plain[pol, index], kinds)
    return {"plain": plain, "differential": differential}


def all_checks(out, matched, record, meta):
    failures = []
    names = [name for _, _, _, name in matched]
    print("check: decoding per superframe %s" % " ".join(names))
    for _, index, wrong, name in matched:
        if wrong > ERRORS_PER_SUPERFRAME:
            failures.append("superframe %d (%s) has %d bit errors" % (index, name, wrong))
    return failures + exact_checks(out, matched, record, meta)


if __name__ == "__main__":
    argv = sys.argv[1:]
    out = pathlib.Path(toptest.options(argv, check=True).out)
    toptest.check_chain(argv, expected=decoded_ways(out), extra=all_checks)
