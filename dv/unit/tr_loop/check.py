#!/usr/bin/env python3
"""Replay the logged loop and rotation inputs through the model and compare the outputs."""

import argparse
import collections
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tr"))
import tr_model  # noqa: E402

KP_SHIFT = 6
KI_SHIFT = 12
HISTORY_CYCLES = 64


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    path = os.path.join(args.out, "loop_log.txt")
    if not os.path.isfile(path):
        print("tr_loop check: no loop_log.txt")
        return 1
    with open(path) as handle:
        records = [[int(field) for field in line.split()] for line in handle if line.strip()]
    if not records:
        print("tr_loop check: empty loop_log.txt")
        return 1
    print(f"tr_loop check: replaying {len(records)} cycles")

    model = tr_model.Loop(KP_SHIFT, KI_SHIFT)
    rotation = tr_model.Rotation(args.symbols_per_beat)
    history = collections.deque([(0, 0)], maxlen=HISTORY_CYCLES)
    update_s1 = False
    delta = 0
    expected_strobe = None
    last_preload = 0
    loop_reset_before = True
    strobes = mismatches = preload_checks = 0

    def report(cycle, message):
        nonlocal mismatches
        mismatches += 1
        if mismatches <= 10:
            print(f"tr_loop check: cycle {cycle} {message}")

    for cycle, record in enumerate(records):
        (clear, enable, loop_reset, preload, preload_value, error_valid, error, error_real,
         slip_done, strobe, tau, slip, locked, rate, rotation_valid, rotation_re,
         rotation_im, block_valid) = record

        # Compare what the previous edge produced
        observed = (tau, slip) if strobe else None
        if observed != expected_strobe:
            report(cycle, f"strobe {observed}, model {expected_strobe}")
        strobes += bool(strobe)
        if bool(locked) != model.locked:
            report(cycle, f"locked {locked}, model {model.locked}")
        if rate != model.rate:
            report(cycle, f"rate {rate}, model {model.rate}")

        # Every new preload value must come from a recent rotation average
        if preload_value != last_preload:
            preload_checks += 1
            if preload_value not in {rotation.preload_of(state) for state in history}:
                report(cycle, f"preload {preload_value} matches no recent rotation average")
            last_preload = preload_value
        # Restart the rotation average on a soft reset and when a loop reset begins
        restart = clear or (loop_reset and not loop_reset_before)
        loop_reset_before = loop_reset
        if restart:
            rotation = tr_model.Rotation(args.symbols_per_beat)
            history.clear()
        elif rotation_valid:
            rotation.step((rotation_re, rotation_im))
        history.append((rotation.average_re, rotation.average_im))

        # Apply this edge to the loop
        expected_strobe = None
        if clear or loop_reset:
            model = tr_model.Loop(KP_SHIFT, KI_SHIFT)
            update_s1 = False
            if loop_reset and not clear:
                expected_strobe = (0, tr_model.SLIP_NONE)
            continue
        set_pending = False
        if update_s1:
            expected_strobe = model.advance(delta)
            set_pending = expected_strobe[1] != tr_model.SLIP_NONE
            if enable:
                model.update_lock()
        if not enable:
            model.disable()
        model.track_pending(set_pending, block_valid, slip_done)
        update = bool(error_valid and enable)
        if update:
            delta = model.integrate(error, error_real, preload_value if preload else None)
        elif preload:
            model.rate = preload_value
        update_s1 = update

    print(f"tr_loop check: {strobes} strobes, {preload_checks} preload values, "
          f"{mismatches} mismatches against the model")
    if strobes == 0 or preload_checks == 0:
        print("tr_loop check: FAIL nothing to compare")
        return 1
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
