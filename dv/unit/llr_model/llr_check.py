"""Compare the demapper's output dump with the model."""

import argparse
import os
import sys

import numpy as np

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, here)
import llr_model as lm  # noqa: E402

LATENCY = 5


def unpack_llr(value, p):
    count = p * 2 * 4
    raw = np.frombuffer(value.to_bytes((6 * count + 7) // 8, "little"), dtype=np.uint8)
    bits = np.unpackbits(raw, bitorder="little")[:6 * count].reshape(count, 6).astype(np.int64)
    field = bits @ (1 << np.arange(6))
    return np.where(field >= 32, field - 64, field).reshape(p, 2, 4)


RING_VARIANCE_MIN = 36
RING_VARIANCE_MAX = 3641
RING_PILOT_ERROR_LIMIT = 31
RING_ERRORS_MAX = 511
RING_DIVIDE_CYCLES = 34


def pilot_errors(re, im, pilot, reference):
    """Known symbols of a beat outside their reference quadrant, zero counting as positive."""
    count = 0
    for pol in range(re.shape[0]):
        ref_re = (reference[pol] == 0) | (reference[pol] == 3)
        ref_im = (reference[pol] == 0) | (reference[pol] == 1)
        wrong = ((re[pol] >= 0) != ref_re) | ((im[pol] >= 0) != ref_im)
        count += int(np.sum(wrong & pilot.astype(bool)))
    return count


def ring_model(stim, controls, lines, p):
    """Changes of the ring estimate port (cycle, valid, offset) by the rule of the demapper
    page, cycle by cycle. A beat on the input port in cycle c is in the first stage in c + 1,
    where the clear events of that cycle are seen."""
    tree_delay = 4 + int(np.log2(4 * p))
    cycles = len(lines)
    state = {"valid": 0, "offset": 0}
    nu_r = 0
    clean = pending = take = False
    mode_seen = False
    last_mode = 0
    started = False
    energy = errors = energy_mode = 0
    jobs = {}
    changes = []
    shown = (0, 0)
    for t in range(cycles):
        locked, reset, ring_clear = (int(v) for v in controls[t])
        beat = None
        if t >= 1 and lines[t - 1] >= 0 and not controls[t - 1, 1]:
            beat = int(lines[t - 1])
        visible = (state["valid"], state["offset"])
        if visible != shown:
            changes.append((t, visible[0], visible[1]))
            shown = visible
        if reset:
            state = {"valid": 0, "offset": 0}
            nu_r = 0
            clean = pending = take = False
            mode_seen = False
            last_mode = 0
            started = False
            energy = errors = energy_mode = 0
            jobs = {}
            continue
        mode = int(stim["mode"][beat]) if beat is not None else last_mode
        event = (not locked) or bool(ring_clear) or (beat is not None and mode_seen and mode != last_mode)
        sf_start = beat is not None and bool(stim["sf_start"][beat])
        done = jobs.pop(t, None)

        # Registers at the end of the cycle
        next_take = done is not None and pending and done["pass"] and done["mode"] == 1 and not event
        if event:
            state["valid"] = 0
        elif take:
            state = {"valid": 1, "offset": 18 * nu_r}
        if done is not None:
            nu_r = min(RING_VARIANCE_MAX, max(RING_VARIANCE_MIN, done["variance"]))
        take = next_take
        if event:
            clean = pending = False
        elif sf_start:
            pending = clean and last_mode == 1
            clean = True
        elif done is not None:
            pending = False
        if beat is not None:
            mode_seen = True
            last_mode = mode

            # Sum energy and pilot errors of the superframe as the noise unit does
            args = (stim["re"][beat], stim["im"][beat], stim["pilot"][beat], stim["reference"][beat])
            beat_energy = lm.beat_energy(*args, mode)
            beat_errors = pilot_errors(*args)
            if sf_start:
                if started:
                    jobs[t + tree_delay + RING_DIVIDE_CYCLES] = {
                        "variance": lm.variance_from_energy(energy, energy_mode),
                        "pass": errors <= RING_PILOT_ERROR_LIMIT, "mode": energy_mode}
                energy, errors, energy_mode, started = beat_energy, beat_errors, mode, True
            else:
                energy = min(lm.ENERGY_MAX, energy + beat_energy)
                errors = min(RING_ERRORS_MAX, errors + beat_errors)
    return changes


def check_ring(out, stim, controls, lines, p, fail):
    """Compare the changes of the ring estimate port with the rule."""
    last = len(lines) - 1
    want = [entry for entry in ring_model(stim, controls, lines, p) if entry[0] < last]
    got = []
    with open(os.path.join(out, "ring.txt")) as handle:
        for line in handle:
            cycle, valid, offset = (int(v) for v in line.split())
            if cycle < last:
                got.append((cycle, valid, offset))
    sets = sum(1 for entry in want if entry[1])
    print(f"check: ring estimate port: {len(got)} changes, model {len(want)} ({sets} sets)", flush=True)
    for entry in want[:12]:
        print(f"check: ring model cycle {entry[0]} valid {entry[1]} offset {entry[2]}", flush=True)
    for index in range(max(len(got), len(want))):
        have = got[index] if index < len(got) else None
        expect = want[index] if index < len(want) else None
        if have != expect:
            fail(f"ring change {index}: got {have}, expected {expect}")
            break
    return sets


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    p = args.symbols_per_beat
    with np.load(os.path.join(args.out, "stimulus.npz")) as archive:
        stim = {key: archive[key] for key in archive.files}
    controls = stim["controls"]
    lines = stim["lines"]
    cycles = len(lines)

    # Run the model cycle by cycle
    model = lm.Demapper()
    expected = {}
    variance_log = []
    for cycle in range(cycles):
        if controls[cycle, 1]:
            model.reset()
            continue
        index = lines[cycle]
        if index < 0:
            continue
        llr = model.beat(stim["re"][index], stim["im"][index], stim["mask"][index], stim["pilot"][index],
                         stim["reference"][index], stim["sf_start"][index], int(stim["mode"][index]))
        out_cycle = cycle + LATENCY
        survives = out_cycle < cycles and not controls[cycle:out_cycle + 1, 1].any() and controls[out_cycle, 0]
        if survives:
            expected[out_cycle] = (index, llr)
        if stim["sf_start"][index]:
            variance_log.append((model.variance, model.variance_valid, model.scale))
    print(f"check: model expects {len(expected)} output beats", flush=True)

    errors = 0
    seen = set()
    counts = {"saturated": 0, "zero_rule": 0, "compared": 0}

    def fail(message):
        nonlocal errors
        errors += 1
        if errors <= 20:
            print(f"check: MISMATCH {message}", flush=True)

    with open(os.path.join(args.out, "dump.txt")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 5:
                continue
            cycle = int(fields[0])
            sf_start = int(fields[1])
            mode = int(fields[2])
            mask = int(fields[3], 16)
            llr = unpack_llr(int(fields[4], 16), p)
            if cycle not in expected:
                fail(f"unexpected output in cycle {cycle}")
                continue
            seen.add(cycle)
            index, want = expected[cycle]
            if mode != int(stim["mode"][index]):
                fail(f"mode {mode} for beat {index}, expected {stim['mode'][index]}")
            if sf_start != int(stim["sf_start"][index]):
                fail(f"sf_start for beat {index}")
            if mask != sum(int(v) << i for i, v in enumerate(stim["mask"][index])):
                fail(f"mask for beat {index}")
            if not np.array_equal(llr, want):
                bad = np.argwhere(llr != want)[0]
                fail(f"beat {index} symbol {bad[0]} pol {bad[1]} position {bad[2]}: "
                     f"got {llr[tuple(bad)]}, expected {want[tuple(bad)]}")
            counts["compared"] += 1
            counts["saturated"] += int(np.sum(np.abs(want) == 31))
            counts["zero_rule"] += int(np.sum(np.abs(want) == 1))
    missing = set(expected) - seen
    if missing:
        fail(f"{len(missing)} expected output beats missing, first in cycle {min(missing)}")
    with open(os.path.join(args.out, "status.txt")) as handle:
        variance, valid = [int(v) for v in handle.read().split()]
    print(f"check: final noise variance {variance} (valid {valid}), model {model.variance} "
          f"(valid {int(model.variance_valid)})", flush=True)
    if variance != model.variance or valid != int(model.variance_valid):
        fail("noise variance status")
    print(f"check: {counts['compared']} beats compared, {counts['saturated']} saturated and "
          f"{counts['zero_rule']} magnitude-1 LLRs expected", flush=True)
    for entry in variance_log:
        print(f"check: at superframe start: variance {entry[0]} valid {entry[1]} scale {entry[2]}", flush=True)
    ring_sets = check_ring(args.out, stim, controls, lines, p, fail)
    if stim.get("ring_sets_min") is not None and ring_sets < int(stim["ring_sets_min"]):
        fail(f"only {ring_sets} ring estimates set")
    if counts["compared"] == 0:
        fail("nothing compared")
    if errors:
        print(f"check: FAILED with {errors} mismatches", flush=True)
        sys.exit(1)
    print("check: PASSED", flush=True)


if __name__ == "__main__":
    main()
