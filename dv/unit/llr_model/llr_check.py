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
    if counts["compared"] == 0:
        fail("nothing compared")
    if errors:
        print(f"check: FAILED with {errors} mismatches", flush=True)
        sys.exit(1)
    print("check: PASSED", flush=True)


if __name__ == "__main__":
    main()
