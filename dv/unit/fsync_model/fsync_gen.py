"""Stimulus and expected values for the frame-synchronizer tests."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import frame_model as fm  # noqa: E402


def defaults():
    return {
        "superframes": 8,
        "mode": 0,
        "diff": 0,
        "swap": 0,
        "rotation": (1, 3),
        "skew": 3,
        "sigma": 0.0,
        "slips": [],
        "bubbles": 0.0,
        "singular": 0,
        "reset_beat": -1,
        "reset_cycles": 0,
        "hard_reset_beat": -1,
        "hard_reset_cycles": 0,
        "restart_beat": -1,
        "threshold": 48,
        "missing_limit": 3,
        "expect_lock": 1,
        "start": None,
        "blank_from": -1,
        "diff_from": None,
        "clear_frame": -1,
        "mode_from": None,
        "flag_slips": 0,
        "unflagged": [],
        "spurious_flags": 0.0,
        "spurious_from": 4,
        "count_offsets": 0,
        "require_count": 0,
        "slip_at_loss": 0,
    }


def build(scenario, out, seed, symbols_per_beat):
    rng = np.random.default_rng(seed)
    p = symbols_per_beat
    sf = fm.SUPERFRAME
    frames = scenario["superframes"]
    mode = scenario["mode"]
    print(f"gen: {frames} superframes, P = {p}, mode {mode}, seed {seed}", flush=True)

    if scenario["diff_from"] is not None:
        diff_from = scenario["diff_from"]
    else:
        diff_from = 0 if scenario["diff"] else -1
    tx_re, tx_im, data_q = fm.transmit(frames, mode, rng, diff_from)
    length = frames * sf
    if scenario["mode_from"] is not None:
        # Switch to 16QAM from one superframe on
        new_re, new_im, new_q = fm.transmit(frames, 1, rng)
        switch = scenario["mode_from"] * sf
        tx_re[:, switch:] = new_re[:, switch:]
        tx_im[:, switch:] = new_im[:, switch:]
        data_q[:, switch:] = new_q[:, switch:]
    if scenario["blank_from"] >= 0:
        # Replace the training words by random QPSK from one superframe on
        for frame in range(scenario["blank_from"], frames):
            for pol in range(2):
                q = rng.integers(0, 4, fm.WORD)
                tx_re[pol, frame * sf:frame * sf + fm.WORD] = fm.SIGN_RE[q] * fm.QPSK_LEVEL
                tx_im[pol, frame * sf:frame * sf + fm.WORD] = fm.SIGN_IM[q] * fm.QPSK_LEVEL
    rotation = np.zeros((2, length), dtype=np.int64)
    slip_total = 0
    for pol in range(2):
        rotation[pol, :] = scenario["rotation"][pol]
    for pol, position, quarters in scenario["slips"]:
        rotation[pol, position:] += quarters
        slip_total += 2 if quarters % 4 == 2 else 1
    rotation %= 4
    rx_re = np.zeros((2, length), dtype=np.int64)
    rx_im = np.zeros((2, length), dtype=np.int64)
    for pol in range(2):
        rx_re[pol], rx_im[pol] = fm.channel(tx_re[pol], tx_im[pol], rotation[pol], rng, scenario["sigma"])

    # Input streams: input polarization i carries transmit polarization source[i]
    start = scenario["start"] if scenario["start"] is not None else int(rng.integers(100, sf - 100))
    skew = scenario["skew"]
    source = [scenario["swap"], 1 - scenario["swap"]]
    if scenario["singular"]:
        source = [0, 0]
    offsets = [start + (skew if source[i] == 1 else 0) for i in range(2)]
    beats = (length - start - 2 * abs(skew) - 64) // p
    in_re = np.zeros((2, beats * p), dtype=np.int64)
    in_im = np.zeros((2, beats * p), dtype=np.int64)
    for i in range(2):
        in_re[i] = rx_re[source[i], offsets[i]:offsets[i] + beats * p]
        in_im[i] = rx_im[source[i], offsets[i]:offsets[i] + beats * p]

    # Marginal flags of carrier recovery on the sub-block grid of each input stream
    marginal = np.zeros((2, length), dtype=bool)
    for i in range(2):
        pol = source[i]
        if scenario["spurious_flags"] > 0:
            first = scenario["spurious_from"] * sf
            grid = np.arange(offsets[i] + ((first - offsets[i]) // 8 + 1) * 8, length, 8)
            marginal[pol, grid[rng.random(len(grid)) < scenario["spurious_flags"]]] = True
        if scenario["flag_slips"]:
            for number, (slip_pol, position, _) in enumerate(scenario["slips"]):
                if slip_pol == pol and number not in scenario["unflagged"]:
                    marginal[pol, offsets[i] + (position - offsets[i] + 4) // 8 * 8] = True
    print(f"gen: {int(marginal.sum())} marginal flags", flush=True)
    in_flags = np.zeros((2, beats * p), dtype=bool)
    for i in range(2):
        in_flags[i] = marginal[source[i], offsets[i]:offsets[i] + beats * p]

    # Expected corrected streams in transmit coordinates
    expected_re = np.zeros((2, length), dtype=np.int64)
    expected_im = np.zeros((2, length), dtype=np.int64)
    model_slips = 0
    final_offset = [0, 0]
    applied = np.zeros((2, length), dtype=np.int8)

    # Lock is lost at the word of the superframe where the missing limit is reached
    loss_slot = -1
    if scenario["blank_from"] >= 0:
        loss_slot = 128 * (scenario["blank_from"] + max(1, scenario["missing_limit"]) - 1)
    model_changes = []
    for pol in range(2):
        u, v = fm.slot_values(rx_re[pol], rx_im[pol], pol, marginal[pol])
        late = fm.late_marks(marginal[pol])
        slot_offsets, slips, changes = fm.decide(u, v, scenario["rotation"][pol], fm.marginal_slots(marginal[pol]),
                                                 pair=fm.paired(p))
        applied[pol] = fm.symbol_offsets(slot_offsets, late)
        model_changes += [(pol, slot, (offset - previous) % 4) for (slot, offset), previous
                          in zip(changes, [scenario["rotation"][pol]] + [offset for _, offset in changes])]
        model_slips += slips
        final_offset[pol] = int(slot_offsets[-1])
        old = fm.two_pilot_rule(u, v, scenario["rotation"][pol])
        print(f"gen: pol {pol} model changes {changes}, two-pilot rule would count {old}", flush=True)
        expected_re[pol], expected_im[pol] = fm.fsync_output(
            rx_re[pol], rx_im[pol], pol, slot_offsets, diff_from, mode, late)
        if scenario["mode_from"] is not None:
            # No differential decoding from the 16QAM superframes on
            switch = scenario["mode_from"] * sf
            plain_re, plain_im = fm.fsync_output(rx_re[pol], rx_im[pol], pol, slot_offsets, -1, 1, late)
            expected_re[pol, switch:] = plain_re[switch:]
            expected_im[pol, switch:] = plain_im[switch:]

    os.makedirs(out, exist_ok=True)
    np.savez(os.path.join(out, "expected.npz"), expected_re=expected_re, expected_im=expected_im,
             tx_re=tx_re, tx_im=tx_im, data_q=data_q, start=start, slips=np.array(scenario["slips"]).reshape(-1, 3),
             diff_from=diff_from, mode=mode,
             mode_from=-1 if scenario["mode_from"] is None else scenario["mode_from"], expect_lock=scenario["expect_lock"], ahead=max(1, p // 32),
             beats_per_frame=sf // p, count_offsets=scenario["count_offsets"],
             require_count=scenario["require_count"],
             rx_re=rx_re.astype(np.int16), rx_im=rx_im.astype(np.int16), rotation=rotation.astype(np.int8),
             applied=applied, model_slips=model_slips, injected_slips=slip_total,
             loss_slot=loss_slot, model_changes=np.array(model_changes, dtype=np.int64).reshape(-1, 3),
             stream_offsets=np.array([offsets[source.index(pol)] if pol in source else 0 for pol in range(2)]),
             paired=int(fm.paired(p)), slip_at_loss=scenario["slip_at_loss"])

    # Commit differential decoding at the tag of a superframe start
    commit_beat = -1
    commit_cycle = -1
    commit_from = scenario["diff_from"] if scenario["mode_from"] is None else scenario["mode_from"]
    if commit_from is not None:
        commit_beat = (commit_from * sf - offsets[source.index(0)]) // p

    # Clear the counters at the input beat that starts a superframe of output X
    clear_beat = -1
    slips_after_clear = slip_total
    if scenario["clear_frame"] >= 0:
        clear_at = scenario["clear_frame"] * sf
        clear_beat = (clear_at - offsets[source.index(0)]) // p
        slips_after_clear = 0
        for _, position, quarters in scenario["slips"]:
            if abs(position - clear_at) < sf // 2:
                print("gen: a slip lies too close to the counter clear", flush=True)
                sys.exit(1)
            if position > clear_at:
                slips_after_clear += 2 if quarters % 4 == 2 else 1

    # Cycle stimulus with optional idle cycles
    flag_digits = (2 * (p // 8) + 3) // 4
    lines = []
    beat = 0
    cycle = 0
    reset_cycle = -1
    hard_reset_cycle = -1
    restart_cycle = -1
    clear_cycle = -1
    while beat < beats:
        if scenario["bubbles"] > 0 and rng.random() < scenario["bubbles"]:
            lines.append(f"0 0000 0000 {0:0{flag_digits}x} {0:0{12 * p}x}")
        else:
            if beat == scenario["reset_beat"]:
                reset_cycle = cycle
            if beat == scenario["hard_reset_beat"]:
                hard_reset_cycle = cycle
            if beat == scenario["restart_beat"]:
                restart_cycle = cycle
            if beat == clear_beat:
                clear_cycle = cycle
            chunk = slice(beat * p, (beat + 1) * p)
            value = fm.to_hex_symbols(in_re[:, chunk], in_im[:, chunk])
            flags = 0
            for i in reversed(range(2)):
                for block in reversed(range(p // 8)):
                    flags = (flags << 1) | int(in_flags[i, beat * p + 8 * block])
            lines.append(f"1 {beat & 0xFFFF:04x} {beat & 0xFFFF:04x} {flags:0{flag_digits}x} {value:0{12 * p}x}")
            beat += 1
        cycle += 1
    if commit_beat >= 0:
        valid_cycles = [i for i, line in enumerate(lines) if line.startswith("1 ")]
        commit_cycle = valid_cycles[max(0, commit_beat - 100)]
    with open(os.path.join(out, "stimulus.hex"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # Lock is due after the second sighting of both words
    last = max(((offsets[i] + sf - 1) // sf + 1) * sf - offsets[i] + 63 for i in range(2))
    drop_beat = -1
    if scenario["blank_from"] >= 0:
        missing = max(1, scenario["missing_limit"])
        frame = scenario["blank_from"] + missing - 1
        drop_beat = max(frame * sf - offsets[i] + 63 for i in range(2)) // p
    params = {
        "commit_beat": commit_beat,
        "commit_cycle": commit_cycle,
        "lock_beat": last // p,
        "drop_beat": drop_beat,
        "cycles": len(lines),
        "threshold": scenario["threshold"],
        "missing_limit": scenario["missing_limit"],
        "mode": mode,
        "diff": scenario["diff"],
        "expect_lock": scenario["expect_lock"],
        "expect_swapped": scenario["swap"],
        "expect_slips": slips_after_clear,
        "expect_singularity": scenario["singular"],
        "expect_quadrant_x": int(rotation[0, -1]),
        "expect_quadrant_y": int(rotation[1, -1]),
        "reset_cycle": reset_cycle,
        "reset_cycles": scenario["reset_cycles"],
        "hard_reset_cycle": hard_reset_cycle,
        "hard_reset_cycles": scenario["hard_reset_cycles"],
        "look_ahead": fm.look_ahead(p),
        "restart_cycle": restart_cycle,
        "clear_cycle": clear_cycle,
        "commit_mode": 1 if scenario["mode_from"] is not None else -1,
    }
    with open(os.path.join(out, "params.txt"), "w") as handle:
        for key, value in params.items():
            handle.write(f"{key} {value}\n")
    print(f"gen: start {start}, {beats} beats in {len(lines)} cycles, injected slips {slip_total}, "
          f"model slips {model_slips}", flush=True)
    if scenario["count_offsets"]:
        # The check compares the model's count with the injected one after the run
        params["expect_slips"] = model_slips
        with open(os.path.join(out, "params.txt"), "w") as handle:
            for key, value in params.items():
                handle.write(f"{key} {value}\n")
    elif scenario["expect_lock"] and model_slips != slip_total:
        print("gen: the model does not count the injected slips", flush=True)
        sys.exit(1)


def main(scenario):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    build(scenario, args.out, args.seed, args.symbols_per_beat)
