"""Compare the frame synchronizer's output dump with the model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import frame_model as fm  # noqa: E402


def check_offsets(slips, corrupted, covered, rotation, applied, expected, fail):
    """Corrupted data symbols per slip, each given to the nearest slip of its polarization."""
    length = corrupted.shape[1]
    mask = np.tile(fm.data_mask(), length // fm.SUPERFRAME)
    undecided_from = int(expected.get("decided_out", -1)) + 1
    model = (applied != rotation) & mask & covered
    worst = 0
    for pol in range(2):
        at = np.array(sorted(position for slip_pol, position, _ in slips if slip_pol == pol))
        if len(at) == 0:
            continue
        bounds = np.concatenate(([0], (at[:-1] + at[1:]) // 2 + 1, [length]))
        for index, position in enumerate(at):
            region = slice(bounds[index], bounds[index + 1])
            got = int(corrupted[pol, region].sum())
            want = int(model[pol, region].sum())
            worst = max(worst, got)
            print(f"check: slip on pol {pol} at {position}: {got} corrupted data symbols (model {want})",
                  flush=True)
            if not covered[position] and not 0 < undecided_from <= position // fm.SLOT + 1:
                fail(f"slip at {position} fell outside the compared output")
            if got != want:
                fail(f"slip at {position}: {got} corrupted data symbols, model {want}")
            if got > 128:
                fail(f"slip at {position} corrupted {got} data symbols")
    stray = int(corrupted.sum()) - int(model.sum())
    print(f"check: at most {worst} corrupted data symbols per slip, "
          f"model slips {int(expected['model_slips'])}, injected {int(expected['injected_slips'])}",
          flush=True)
    if stray:
        fail(f"{stray} corrupted data symbols more than the model")
    if int(expected["model_slips"]) != int(expected["injected_slips"]):
        if int(expected["require_count"]):
            fail("the slip count differs from the injected slips")
        else:
            print("check: the slip count differs from the injected slips, which this test reports "
                  "without failing", flush=True)


def check_loss(expected, status, needed_out, p, fail):
    """Slips counted when lock is lost: every slot decided before the loss, none after it.

    The slots stepped before the loss are those whose pilot (training symbol 63 for slot 0)
    entered before the input beat in which the testbench saw lock fall. A slot is decided seven
    slots after it steps, and the tracked output shows that every slot up to the one the last
    tracked beat needs was decided."""
    slip_count, drop_beat = status[4], status[7]
    if drop_beat < 0:
        fail("lock was not lost")
        return
    changes = expected["model_changes"]
    low = high = 0
    inside = 0
    for pol in range(2):
        end = int(expected["stream_offsets"][pol]) + drop_beat * p
        stepped = max(j for j in range(len(expected["rotation"][pol]) // fm.SLOT)
                      if fm.SLOT * j + (fm.WORD - 1 if j % 128 == 0 else 0) < end)
        if int(expected["paired"]) and stepped % 2 == 0:
            stepped -= 1
        limit = stepped - fm.DEPTH
        turns = {int(slot): int(turn) for change_pol, slot, turn in changes if change_pol == pol}
        weight = {slot: 2 if turn == 2 else 1 for slot, turn in turns.items()}
        low += sum(count for slot, count in weight.items() if slot <= needed_out)
        high += sum(count for slot, count in weight.items() if slot <= limit)
        late = [slot for slot in turns if limit < slot <= stepped]
        inside += len(late)
        print(f"check: pol {pol} stepped up to slot {stepped} before lock fell in input beat {drop_beat}, "
              f"decided at most to {limit}, model changes {sorted(turns)}, inside the decision depth {late}",
              flush=True)
        if needed_out > limit:
            fail(f"pol {pol}: a tracked beat needs slot {needed_out}, beyond slot {limit}, the last "
                 f"that can be decided before the loss")
    print(f"check: the tracked output needs slots up to {needed_out}, slip count {slip_count}, "
          f"model {low} to {high} for the slots decided before the loss", flush=True)
    if not low <= slip_count <= high:
        fail(f"slip count {slip_count} after the loss of lock, the model counts {low} to {high}")
    if int(expected["slip_at_loss"]) and inside == 0:
        fail("no slip lies inside the decision depth when lock is lost")


def main():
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
    tx_re = expected["tx_re"]
    tx_im = expected["tx_im"]
    data_q = expected["data_q"]
    start = int(expected["start"])
    slips = expected["slips"]
    diff_from = int(expected["diff_from"])
    mode = int(expected["mode"])
    length = exp_re.shape[1]
    mask_sf = fm.data_mask()
    known = [fm.known_quadrants(0), fm.known_quadrants(1)]

    errors = 0
    checked = 0
    tracked_beats = 0
    position = None
    corrupted = np.zeros((2, length), dtype=bool)
    count_offsets = int(expected.get("count_offsets", 0))
    if count_offsets:
        rx_re = expected["rx_re"].astype(np.int64)
        rx_im = expected["rx_im"].astype(np.int64)
        rotation = expected["rotation"].astype(np.int64)
        applied = expected["applied"].astype(np.int64)
    covered = np.zeros(length, dtype=bool)
    loss_slot = int(expected.get("loss_slot", -1))
    needed_out = -1

    def fail(message):
        nonlocal errors
        errors += 1
        if errors <= 20:
            print(f"check: MISMATCH {message}", flush=True)

    params = {}
    with open(os.path.join(args.out, "params.txt")) as handle:
        for line in handle:
            key, value = line.split()
            params[key] = int(value)
    pilot_slot = np.zeros(sf, dtype=bool)
    pilot_slot[fm.SLOT::fm.SLOT] = True
    counted = []

    with open(os.path.join(args.out, "dump.txt")) as handle:
        lines = handle.read().split("\n")
    print(f"check: {len(lines)} output beats in the dump", flush=True)
    for line in lines:
        if not line.strip():
            continue
        fields = line.split()
        sf_start = int(fields[0])
        tag = int(fields[1], 16)
        mask = int(fields[2], 16)
        pilot = int(fields[3], 16)
        reference = int(fields[4], 16)
        re, im = fm.from_hex_symbols(int(fields[5], 16), p)
        after_clear = int(fields[6])
        tracked = (mask | pilot) != 0
        if not tracked:
            if sf_start:
                fail(f"sf_start on an untracked beat, tag {tag}")
            position = None
            counted.append((after_clear, 0, 0))
            continue
        if (mask | pilot) != (1 << p) - 1 or (mask & pilot) != 0:
            fail(f"mask {mask:x} and pilot {pilot:x} do not partition tag {tag}")
        if sf_start:
            frame = (tag * p + start) // sf + 1
            if (frame * sf - start) // p != tag:
                frame -= 1
            if (frame * sf - start) // p != tag:
                fail(f"sf_start tag {tag} does not hold the start of any superframe")
                position = None
                continue
            if position is not None and position != frame * sf:
                fail(f"superframe start at {frame * sf}, expected position {position}")
            position = frame * sf
        if position is None:
            fail(f"tracked beat before any superframe start, tag {tag}")
            continue
        if position + p > length:
            counted.append((after_clear, None, None))
            break
        tracked_beats += 1
        # Every beat waits for the slot after its last one
        needed_out = max(needed_out, (position + p) // fm.SLOT)
        covered[position:position + p] = True
        n = np.arange(position, position + p) % sf
        exp_mask = mask_sf[n]
        got_mask = np.array([(mask >> i) & 1 for i in range(p)], dtype=bool)
        got_pilot = np.array([(pilot >> i) & 1 for i in range(p)], dtype=bool)
        checked += 1
        if not np.array_equal(got_mask, exp_mask) or not np.array_equal(got_pilot, ~exp_mask):
            fail(f"mask at position {position}")
        for pol in range(2):
            got_ref = np.array([(reference >> (2 * (pol * p + i))) & 3 for i in range(p)])
            exp_ref = np.where(exp_mask, 0, known[pol][n])
            if not np.array_equal(got_ref, exp_ref):
                fail(f"reference pol {pol} at position {position}")
            window = slice(position, position + p)
            if not (np.array_equal(re[pol], exp_re[pol, window]) and np.array_equal(im[pol], exp_im[pol, window])):
                bad = np.nonzero((re[pol] != exp_re[pol, window]) | (im[pol] != exp_im[pol, window]))[0]
                fail(f"symbols pol {pol} at position {position}, indices {bad[:8]}, "
                     f"got {re[pol, bad[0]]},{im[pol, bad[0]]} expected {exp_re[pol, position + bad[0]]},"
                     f"{exp_im[pol, position + bad[0]]}")
            if count_offsets:
                # Offset each output symbol was turned back by, against the channel's
                window_n = slice(position, position + p)
                found = np.full(p, -1)
                for quarters in range(3, -1, -1):
                    t_re, t_im = fm.turn_back(rx_re[pol, window_n], rx_im[pol, window_n], quarters)
                    found = np.where((t_re == re[pol]) & (t_im == im[pol]), quarters, found)
                if np.any(found < 0):
                    fail(f"pol {pol} at position {position}: output is no turn of the received symbol")
                corrupted[pol, window_n] = (found != rotation[pol, window_n]) & exp_mask
                continue
            # Corrupted data symbols against the transmitted data
            decoded = (diff_from >= 0) & (np.arange(position, position + p) // sf >= diff_from)
            if mode == 0:
                wrong = np.where(decoded, fm.quadrant(re[pol], im[pol]) != data_q[pol, window],
                                 fm.quadrant(re[pol], im[pol]) != fm.quadrant(tx_re[pol, window],
                                                                               tx_im[pol, window]))
            else:
                wrong = (np.abs(re[pol] - tx_re[pol, window]) > 256) | (np.abs(im[pol] - tx_im[pol, window]) > 256)
            corrupted[pol, window] = wrong & exp_mask
        # Pilots of the beat and the model's pilot errors
        beat_pilots = 0
        beat_errors = 0
        for pol in range(2):
            window = slice(position, position + p)
            at = pilot_slot[n]
            beat_pilots += int(at.sum())
            beat_errors += int((fm.quadrant(exp_re[pol, window], exp_im[pol, window]) != known[pol][n])[at].sum())
        counted.append((after_clear, beat_pilots, beat_errors))
        position += p

    print(f"check: {tracked_beats} tracked beats compared, {checked} checks", flush=True)
    with open(os.path.join(args.out, "status.txt")) as handle:
        status = [int(v) for v in handle.read().split()]
    if loss_slot >= 0:
        expected["decided_out"] = needed_out
        check_loss(expected, status, needed_out, p, fail)
    if count_offsets:
        check_offsets(slips, corrupted, covered, rotation, applied, expected, fail)
        slips = []
    for pol, at, quarters in slips:
        region = slice(max(0, at - 2 * sf // 4), min(length, at + sf // 4))
        count = int(corrupted[pol, region].sum())
        seen = bool(covered[at]) if at < length else False
        print(f"check: slip on pol {pol} at {at} by {quarters} quarter turns: {count} corrupted data symbols"
              f"{'' if seen else ' (not in the compared output)'}", flush=True)
        if not seen:
            fail(f"slip at {at} fell outside the compared output")
        if count > 128:
            fail(f"slip at {at} corrupted {count} data symbols")
    # The reported commit tag names a coming superframe start of output X
    with open(os.path.join(args.out, "status.txt")) as handle:
        sf_out_beat, sf_in_beat, sf_tag_valid, last_tag, slip_count, pilot_count, error_count = [
            int(v) for v in handle.read().split()][:7]
    if int(expected["expect_lock"]):
        target = (sf_out_beat - int(expected["ahead"]) * int(expected["beats_per_frame"])) % 65536
        frames = [k for k in range(length // sf + 8) if ((k * sf - start) // p) % 65536 == target]
        print(f"check: reported superframe tag {sf_out_beat} (valid {sf_tag_valid}) is "
              f"{int(expected['ahead'])} superframes after the start at beat {target}, "
              f"last output start at beat {last_tag}", flush=True)
        if not sf_tag_valid or not frames or sf_in_beat != sf_out_beat:
            fail("reported superframe tag")
        elif not 0 <= target - last_tag <= int(expected["beats_per_frame"]):
            fail("reported superframe tag is not the start after the last output start")
    # Counters after a clear: every beat output after it except the last one,
    # which no later step adds
    if params["clear_cycle"] >= 0:
        after = [entry for entry in counted[:-1] if entry[0]]
        if any(entry[1] is None for entry in after):
            fail("a counted beat lies outside the model's stream")
        want_pilots = sum(entry[1] for entry in after if entry[1] is not None)
        want_errors = sum(entry[2] for entry in after if entry[2] is not None)
        print(f"check: after the counter clear, pilots {pilot_count} (model {want_pilots}), pilot errors "
              f"{error_count} (model {want_errors}), slips {slip_count}", flush=True)
        if not after:
            fail("no output beat after the counter clear")
        if pilot_count != want_pilots or error_count != want_errors:
            fail("pilot counters after the clear")
    if len(slips) == 0:
        print(f"check: corrupted data symbols with no slip: {int(corrupted.sum())}", flush=True)
    if checked == 0 and int(expected["expect_lock"]):
        fail("no tracked output was compared")
    if errors:
        print(f"check: FAILED with {errors} mismatches", flush=True)
        sys.exit(1)
    print("check: PASSED", flush=True)


if __name__ == "__main__":
    main()
