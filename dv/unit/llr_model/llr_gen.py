"""Stimulus for the demapper tests."""

import argparse
import os
import sys

import numpy as np

here = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(here, "..", "fsync_model"))
import frame_model as fm  # noqa: E402


def defaults():
    return {
        "superframes": 5,
        "modes": [0, 0, 0, 0, 0],
        "sigma": [512.0 / 2.054] * 5,
        "offset": 100,
        "bubbles": 0.05,
        "unlocked": [(0, 40), (1500, 1530)],
        "reset": None,
        "commit": None,
        "special": True,
        "ring_clear": [],
        "bad_pilots": {},
    }


SPECIAL = [0, 1, -1, 2, -2, 511, 512, 513, -512, -511, -513, 2047, -2048, 1023, -1024, 3]


def build(scenario, out, seed, p):
    rng = np.random.default_rng(seed)
    sf = fm.SUPERFRAME
    beats_per_frame = sf // p
    frames = scenario["superframes"]
    mask_sf = fm.data_mask()
    known = [fm.known_quadrants(0), fm.known_quadrants(1)]
    print(f"gen: {frames} superframes at P = {p}, modes {scenario['modes']}, seed {seed}", flush=True)

    beats = []
    for frame in range(frames):
        mode = scenario["modes"][frame]
        level = fm.QPSK_LEVEL if mode == 0 else 3 * fm.QAM_UNIT
        sigma = scenario["sigma"][frame]
        re = np.zeros((2, sf))
        im = np.zeros((2, sf))
        for pol in range(2):
            kq = known[pol][~mask_sf]
            re[pol, ~mask_sf] = fm.SIGN_RE[kq] * level
            im[pol, ~mask_sf] = fm.SIGN_IM[kq] * level
            count = int(mask_sf.sum())
            if mode == 0:
                q = rng.integers(0, 4, count)
                re[pol, mask_sf] = fm.SIGN_RE[q] * fm.QPSK_LEVEL
                im[pol, mask_sf] = fm.SIGN_IM[q] * fm.QPSK_LEVEL
            else:
                re[pol, mask_sf] = (2 * rng.integers(0, 4, count) - 3) * fm.QAM_UNIT
                im[pol, mask_sf] = (2 * rng.integers(0, 4, count) - 3) * fm.QAM_UNIT
        re = np.clip(np.round(re + rng.normal(0, sigma, re.shape)), -2048, 2047).astype(np.int64)
        im = np.clip(np.round(im + rng.normal(0, sigma, im.shape)), -2048, 2047).astype(np.int64)

        # Turn some known symbols by a half turn, so that they count as pilot errors
        bad = scenario["bad_pilots"].get(frame, 0)
        if bad:
            positions = np.nonzero(~mask_sf)[0][:bad]
            re[:, positions] = -re[:, positions]
            im[:, positions] = -im[:, positions]
        if scenario["special"]:
            data_positions = np.nonzero(mask_sf)[0][100:100 + len(SPECIAL) ** 2]
            grid_re = np.repeat(SPECIAL, len(SPECIAL))
            grid_im = np.tile(SPECIAL, len(SPECIAL))
            for pol in range(2):
                re[pol, data_positions] = grid_re[:len(data_positions)]
                im[pol, data_positions] = grid_im[:len(data_positions)][::-1 if pol else 1]
        for beat in range(beats_per_frame):
            window = slice(beat * p, (beat + 1) * p)
            n = np.arange(beat * p, (beat + 1) * p)
            reference = np.zeros((2, p), dtype=np.int64)
            for pol in range(2):
                reference[pol] = np.where(mask_sf[n], 0, known[pol][n])
            beats.append({
                "re": re[:, window], "im": im[:, window], "mask": mask_sf[n].astype(int),
                "pilot": (~mask_sf[n]).astype(int), "reference": reference, "sf_start": int(beat == 0),
                "mode": mode, "frame": frame,
            })
    offset = scenario["offset"] % beats_per_frame
    beats = beats[offset:]

    lines = []
    cycle = 0
    index = 0
    while index < len(beats):
        if rng.random() < scenario["bubbles"]:
            lines.append(None)
        else:
            lines.append(index)
            index += 1
        cycle += 1
    for _ in range(10):
        lines.append(None)

    with open(os.path.join(out, "stimulus.hex"), "w") as handle:
        for entry in lines:
            if entry is None:
                handle.write(f"0 0000 0 {0:0{(p + 3) // 4}x} {0:0{(p + 3) // 4}x} {0:0{p}x} {0:0{12 * p}x}\n")
                continue
            b = beats[entry]
            mask = sum(int(v) << i for i, v in enumerate(b["mask"]))
            pilot = sum(int(v) << i for i, v in enumerate(b["pilot"]))
            reference = 0
            for pol in reversed(range(2)):
                for i in reversed(range(p)):
                    reference = (reference << 2) | int(b["reference"][pol, i])
            value = fm.to_hex_symbols(b["re"], b["im"])
            handle.write(f"1 {entry & 0xFFFF:04x} {b['sf_start']} {mask:0{(p + 3) // 4}x} {pilot:0{(p + 3) // 4}x} "
                         f"{reference:0{p}x} {value:0{12 * p}x}\n")

    controls = np.zeros((len(lines), 3), dtype=np.int64)
    controls[:, 0] = 1
    for first, last in scenario["unlocked"]:
        controls[first:last, 0] = 0
    for first, last in scenario["ring_clear"]:
        controls[first:last, 2] = 1
    if scenario["reset"] is not None:
        first, length = scenario["reset"]
        controls[first:first + length, 1] = 1
    commit_cycle = -1
    commit_beat = -1
    commit_mode = 0
    if scenario["commit"] is not None:
        frame, commit_mode = scenario["commit"]
        commit_beat = frame * beats_per_frame - offset
        commit_cycle = max(1, lines.index(commit_beat) - 200)
    np.savez(os.path.join(out, "stimulus.npz"), controls=controls,
             lines=np.array([-1 if v is None else v for v in lines]),
             re=np.array([b["re"] for b in beats]), im=np.array([b["im"] for b in beats]),
             mask=np.array([b["mask"] for b in beats]), pilot=np.array([b["pilot"] for b in beats]),
             reference=np.array([b["reference"] for b in beats]), sf_start=np.array([b["sf_start"] for b in beats]),
             mode=np.array([b["mode"] for b in beats]),
             ring_sets_min=scenario.get("ring_sets_min", 0))
    with open(os.path.join(out, "controls.hex"), "w") as handle:
        for row in controls:
            handle.write(f"{row[0]} {row[1]} {row[2]}\n")
    with open(os.path.join(out, "params.txt"), "w") as handle:
        handle.write(f"cycles {len(lines)}\n")
        handle.write(f"initial_mode {scenario['modes'][0]}\n")
        handle.write(f"commit_cycle {commit_cycle}\n")
        handle.write(f"commit_beat {commit_beat}\n")
        handle.write(f"commit_mode {commit_mode}\n")
    print(f"gen: {len(beats)} beats in {len(lines)} cycles, commit at cycle {commit_cycle} for beat {commit_beat}",
          flush=True)


def main(scenario):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    build(scenario, args.out, args.seed, args.symbols_per_beat)
