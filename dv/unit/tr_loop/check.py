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

    model = tr_model.Loop(KP_SHIFT, KI_SHIFT)
    update_s1 = False
    delta = 0
    expected_strobe = None
    expected_locked = False
    strobes = mismatches = preload_checks = 0
    rotation = tr_model.Rotation()
    history = collections.deque(maxlen=HISTORY_CYCLES)
    history.append((0, 0))
    last_preload = 0
    for cycle, record in enumerate(records):
        (clear, enable, loop_reset, preload, preload_value, error_valid, error, error_real,
         slip_done, strobe, tau, slip, locked, rate, rotation_valid, rotation_re,
         rotation_im) = record

        # Every new preload value must come from a recent rotation average
        if preload_value != last_preload:
            preload_checks += 1
            if preload_value not in {rotation.preload_of(state) for state in history}:
                mismatches += 1
                if mismatches <= 10:
                    print(f"tr_loop check: cycle {cycle} preload {preload_value} "
                          "matches no recent rotation average")
            last_preload = preload_value
        if clear:
            rotation = tr_model.Rotation()
            history.clear()
        if rotation_valid:
            rotation.step((rotation_re, rotation_im))
        history.append((rotation.average_re, rotation.average_im))

        # Compare what the previous edge produced
        observed = (tau, slip) if strobe else None
        if observed != expected_strobe:
            mismatches += 1
            if mismatches <= 10:
                print(f"tr_loop check: cycle {cycle} strobe {observed}, model {expected_strobe}")
        if strobe:
            strobes += 1
        if bool(locked) != expected_locked:
            mismatches += 1
            if mismatches <= 10:
                print(f"tr_loop check: cycle {cycle} locked {locked}, model {expected_locked}")
        if rate != model.rate:
            mismatches += 1
            if mismatches <= 10:
                print(f"tr_loop check: cycle {cycle} rate {rate}, model {model.rate}")

        # Apply this edge
        expected_strobe = None
        if clear or loop_reset:
            model = tr_model.Loop(KP_SHIFT, KI_SHIFT)
            update_s1 = False
            expected_locked = False
            if loop_reset and not clear:
                expected_strobe = (0, tr_model.SLIP_NONE)
            continue
        set_pending = False
        if update_s1:
            slip_value = tr_model.SLIP_NONE
            if not model.pending:
                if model.phase > tr_model.SLIP_THRESHOLD:
                    slip_value = tr_model.SLIP_ADVANCE
                elif model.phase < -tr_model.SLIP_THRESHOLD:
                    slip_value = tr_model.SLIP_RETARD
            model.phase += delta
            if slip_value == tr_model.SLIP_ADVANCE:
                model.phase -= tr_model.ONE_SAMPLE
            elif slip_value == tr_model.SLIP_RETARD:
                model.phase += tr_model.ONE_SAMPLE
            expected_strobe = (model.phase >> (tr_model.PHASE_FRAC_BITS
                                                - tr_model.TAU_FRAC_BITS), slip_value)
            set_pending = slip_value != tr_model.SLIP_NONE
            # Lock state after this update
            if enable:
                if model.lock_average < tr_model.LOCK_EXIT:
                    model.lock_count = 0
                    expected_locked = False
                elif model.lock_average > tr_model.LOCK_ENTER:
                    if model.lock_count + 1 >= tr_model.LOCK_UPDATES:
                        expected_locked = True
                    model.lock_count = min(model.lock_count + 1, tr_model.LOCK_UPDATES)
                else:
                    model.lock_count = 0
        if not enable:
            model.lock_count = 0
            expected_locked = False
        if set_pending:
            model.pending = True
        elif slip_done:
            model.pending = False
        update = error_valid and enable
        if update:
            delta = model.rate + ((error << 11) >> KP_SHIFT)
            model.lock_average += ((error_real >> tr_model.LOCK_SHIFT)
                                   - (model.lock_average >> tr_model.LOCK_SHIFT))
        if preload:
            model.rate = preload_value
        elif update:
            model.rate = min(max(model.rate + ((error << 10) >> KI_SHIFT), -tr_model.RATE_MAX),
                             tr_model.RATE_MAX)
        update_s1 = update

    print(f"tr_loop check: {len(records)} cycles, {strobes} strobes, {preload_checks} preload "
          f"values, {mismatches} mismatches against the model")
    if strobes == 0 or preload_checks == 0:
        print("tr_loop check: FAIL nothing to compare")
        return 1
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
