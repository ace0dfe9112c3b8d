"""Compare the frame synchronizer's output and the demapper's LLRs with the models."""

import argparse
import os
import sys

import numpy as np

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "fsync_model"))
sys.path.insert(0, os.path.join(here, "..", "llr_model"))
import frame_model as fm  # noqa: E402
import fsync_check  # noqa: E402
import llr_check  # noqa: E402
import llr_model as lm  # noqa: E402


def main():
    fsync_check.main()
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    p = args.symbols_per_beat
    sf = fm.SUPERFRAME
    with np.load(os.path.join(args.out, "expected.npz")) as archive:
        expected = {key: archive[key] for key in archive.files}
    exp_re = expected["expected_re"]
    exp_im = expected["expected_im"]
    start = int(expected["start"])
    switch = int(expected["mode_from"]) * sf
    length = exp_re.shape[1]
    mask_sf = fm.data_mask()
    known = [fm.known_quadrants(0), fm.known_quadrants(1)]
    params = {}
    with open(os.path.join(args.out, "params.txt")) as handle:
        for line in handle:
            key, value = line.split()
            params[key] = int(value)

    errors = 0

    def fail(message):
        nonlocal errors
        errors += 1
        if errors <= 20:
            print(f"check: MISMATCH {message}", flush=True)

    # Feed the demapper model with the frame model's beats in output order
    model = lm.Demapper()
    expected_llr = {}
    position = None
    with open(os.path.join(args.out, "dump.txt")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) < 6:
                continue
            sf_start = int(fields[0])
            tag = int(fields[1], 16)
            tracked = (int(fields[2], 16) | int(fields[3], 16)) != 0
            if sf_start:
                frame = (tag * p + start) // sf + 1
                if (frame * sf - start) // p != tag:
                    frame -= 1
                position = frame * sf
            if not tracked:
                position = None
            if position is None or position + p > length:
                zeros = np.zeros((2, p), dtype=np.int64)
                mode = int(tag >= params["commit_beat"])
                llr = model.beat(zeros, zeros, np.zeros(p, dtype=bool), np.zeros(p, dtype=bool), zeros, 0, mode)
                expected_llr[tag] = (llr, mode, 0, 0, None)
                continue
            n = np.arange(position, position + p) % sf
            mode = int(position >= switch)
            reference = np.array([np.where(mask_sf[n], 0, known[pol][n]) for pol in range(2)])
            window = slice(position, position + p)
            llr = model.beat(exp_re[:, window], exp_im[:, window], mask_sf[n], ~mask_sf[n], reference,
                             int(position % sf == 0), mode)
            mask = sum(1 << i for i in range(p) if mask_sf[n[i]])
            expected_llr[tag] = (llr, mode, int(position % sf == 0), mask, position)
            position += p

    # Compare every demapper beat and follow the mode across the switch
    compared = 0
    new_frame_beats = 0
    old_frame_beats = 0
    with open(os.path.join(args.out, "llr_dump.txt")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 5:
                continue
            tag = int(fields[0], 16)
            sf_start = int(fields[1])
            mode = int(fields[2])
            mask = int(fields[3], 16)
            llr = llr_check.unpack_llr(int(fields[4], 16), p)
            if tag not in expected_llr:
                fail(f"demapper beat with tag {tag} has no frame beat")
                continue
            want, want_mode, want_start, want_mask, at = expected_llr[tag]
            compared += 1
            if at is not None and switch <= at < switch + sf:
                new_frame_beats += 1
            if at is not None and switch - sf <= at < switch:
                old_frame_beats += 1
            if mode != want_mode:
                fail(f"mode {mode} at tag {tag}, position {at}, expected {want_mode}")
            if sf_start != want_start or mask != want_mask:
                fail(f"superframe start or mask at tag {tag}")
            if not np.array_equal(llr, want):
                bad = np.argwhere(llr != want)[0]
                fail(f"tag {tag} position {at} symbol {bad[0]} pol {bad[1]} bit {bad[2]}: "
                     f"got {llr[tuple(bad)]}, expected {want[tuple(bad)]}")
    beats_per_frame = sf // p
    print(f"check: {compared} demapper beats compared, {old_frame_beats} of the last QPSK superframe and "
          f"{new_frame_beats} of the first 16QAM superframe", flush=True)
    if new_frame_beats != beats_per_frame or old_frame_beats != beats_per_frame:
        fail("the superframes around the switch were not demapped in full")
    if errors:
        print(f"check: FAILED with {errors} mismatches", flush=True)
        sys.exit(1)
    print("check: PASSED", flush=True)


if __name__ == "__main__":
    main()
