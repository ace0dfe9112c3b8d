"""Play a cycle schedule through the model and write the testbench files."""

import argparse
import json
import os

import numpy as np

from mimo_model import (MimoModel, TAPS, beat_correlation, centroid, moved, recentre_shift,
                        row_correlation, rows_parallel, tap_energy, taps_of, window_correlated)
from stimulus import DEFAULTS, Writer, tap_word

OUTPUT_LATENCY = 4
CORRELATION_ENTRY = 7
DECISION_DELAY = 12
ROW_DELAY = 14
ENERGY_START = 1
REFLECT_AT = 34
LOAD_AT = 35
POWER_DELAY = 10
RDE_STATUS_DELAY = 8
TRACK_SAMPLE = 6
MOVE_AT = 35


def arguments():
    """Output folder, seed and symbols per beat from a generator's command line."""
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    return parser.parse_args()


class Run:
    """Cycles of a run, with the cycles of the status checks that the generator asks for."""

    def __init__(self, rng, p, bubble_rate):
        self.rng = rng
        self.p = p
        self.bubble_rate = bubble_rate
        self.schedule = []
        self.beat = 0
        self.status_checks = []

    def valid_beats(self, count, samples_of, bubbles, row):
        """Valid beats with the samples of samples_of(index) and random bubbles between them;
        returns the cycle of the first."""
        first = None
        for index in range(count):
            while bubbles and index > 0 and self.rng.random() < self.bubble_rate:
                self.schedule.append(dict(row))
            if first is None:
                first = len(self.schedule)
            self.schedule.append(dict(row, samples=samples_of(index), out_beat=self.beat & 0xFFFF))
            self.beat += 1
        return first


class Singularity:
    """Correlation windows and the re-seed sequence, cycle by cycle."""

    def __init__(self, log2p):
        self.log2p = log2p
        self.correlated = []
        self.reset()

    def reset(self):
        self.rows = {}
        self.queue = []
        self.sums = [0, 0, 0, 0]
        self.count = 0
        self.decisions = []
        self.start = None
        self.energy_taps = {}
        self.events = []

    def window_beats(self, window_log2):
        w = min(window_log2, 24)
        return 1 << max(0, w - self.log2p)

    def busy(self, cycle):
        return self.start is not None and self.start < cycle <= self.start + LOAD_AT


class Recentre:
    """Track edge detection and the re-centre sequence, cycle by cycle."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.samples = []
        self.previous = False
        self.start = None
        self.energy_taps = {}
        self.shifts = [0, 0]

    def busy(self, cycle):
        return self.start is not None and self.start <= cycle <= self.start + MOVE_AT

    def status(self, count):
        return (count << 8) | ((self.shifts[1] & 15) << 4) | (self.shifts[0] & 15)


CFG_FIELDS = ("mode", "mu_cma", "mu_rde", "mu_qam", "window_log2", "threshold", "reseed",
              "recentre")


def active_configuration(schedule, rows):
    """Active configuration after each cycle, as the commit register loads it."""
    after = []
    active = {name: 0 for name in CFG_FIELDS}
    loaded = False
    pending = False
    pending_beat = 0
    for entry, row in zip(schedule, rows):
        valid = entry.get("samples") is not None
        tag_hit = valid and pending and (row["out_beat"] & 0xFFFF) == pending_beat
        load = (not loaded) or row["dp_reset"] or tag_hit or (row["commit"] and row["commit_immediate"])
        loaded = True
        if row["dp_reset"] or tag_hit:
            pending = False
        elif row["commit"]:
            pending = not row["commit_immediate"]
            pending_beat = row["commit_beat"] & 0xFFFF
        if load:
            active = {name: row[name] for name in CFG_FIELDS}
        after.append(dict(active))
    return after


def play(out_dir, symbols_per_beat, schedule, readback=(), final_status=True, power_every=0,
         rings_every=0, recentre_checks=()):
    """schedule: list of dicts, one per cycle, with optional 'samples' and control fields.

    readback: cycles at which the tap selected in that cycle is checked.
    power_every: check both error powers after every so many input beats (0 for none).
    rings_every: check the RDE choice and the ring registers after every so many input beats
    and after every beat whose choice differs from the beat before (0 for none).
    recentre_checks: cycles at which the re-centre shifts and count are checked.
    Returns the model, the expected output beats (tag, z), the writer and the re-seed events.
    The re-centre events (trigger, start, move, shifts) are left in writer.recentre_events, and
    every correlated window (decision cycle, row test, row correlation) in writer.correlated.
    """
    model = MimoModel(symbols_per_beat)
    writer = Writer(out_dir, symbols_per_beat)
    rows = [dict(DEFAULTS, **{k: v for k, v in entry.items() if k != "samples"}) for entry in schedule]
    cfg_after = active_configuration(schedule, rows)
    cfg_reset = {name: 0 for name in CFG_FIELDS}
    readback = set(readback)
    sing = Singularity(model.log2p)
    centring = Recentre()
    centring_count = 0
    centring_events = []
    centring_status = []
    correlation_delay = 10 + model.log2p
    pending = []
    power_checks = []
    power_delay = POWER_DELAY + model.log2p // 2
    count = 0
    beats = 0
    last_rde = False
    ring_checks = []
    for cycle, entry in enumerate(schedule):
        row = rows[cycle]
        cfg = cfg_after[cycle - 1] if cycle > 0 else cfg_reset
        beat_cfg = cfg_after[cycle]
        samples = entry.get("samples")
        writer.cycle(samples, **{k: v for k, v in row.items() if k != "valid"})

        # The testbench forces the accumulators through this cycle
        preset = entry.get("preset")
        if preset is not None:
            model.acc = preset.copy()
            writer.preset(cycle, preset)
        if cycle in readback:
            taps = taps_of(model.acc)
            index = row["tap_index"]
            value = taps[row["tap_filter"], index] if index < 15 else np.zeros(2, dtype=np.int64)
            writer.check(cycle, 0, tap_word(value))
        if row["dp_reset"]:
            model.soft_reset()
            sing.reset()
            centring.reset()
            count = 0
            centring_count = 0
            centring_status.append(0)
            pending = [item for item in pending if item[0] + OUTPUT_LATENCY < cycle]
            continue

        # Keep the taps and threshold of this cycle for the decision ROW_DELAY cycles later
        sing.rows[cycle] = (taps_of(model.acc), cfg["threshold"])
        sing.rows.pop(cycle - ROW_DELAY - 1, None)

        # Track edge of the beat that loads stage 6 in this cycle
        for sample in [item for item in centring.samples if item[0] == cycle]:
            _, qam, track = sample
            rising = qam and track and not centring.previous
            centring.previous = track
            # Drop a trigger while a re-centre runs or waits
            if rising and cfg["recentre"] and not row["tap_reset"] and centring.start is None:
                centring.start = sing.start + LOAD_AT + 1 if sing.start is not None else cycle
                centring.energy_taps = {}
                centring_events.append([cycle, centring.start, None, None])
        centring.samples = [item for item in centring.samples if item[0] != cycle]

        # Re-centre sequence: all taps seen during the energy pass
        move = centring.start is not None and cycle == centring.start + MOVE_AT
        if centring.start is not None:
            offset = cycle - centring.start
            if ENERGY_START <= offset < ENERGY_START + TAPS:
                centring.energy_taps[offset - ENERGY_START] = taps_of(model.acc)[:, offset - ENERGY_START]
        before_step = model.acc.copy()

        # Re-seed sequence: X taps seen during the energy pass and at the reflection
        if sing.start is not None:
            offset = cycle - sing.start
            if ENERGY_START <= offset < ENERGY_START + TAPS:
                sing.energy_taps[offset - ENERGY_START] = taps_of(model.acc[[0, 1]])[:, offset - ENERGY_START]
            if offset == REFLECT_AT:
                xx = np.zeros((TAPS, 2), dtype=np.int64)
                xy = np.zeros((TAPS, 2), dtype=np.int64)
                for k in range(TAPS):
                    xx[k] = sing.energy_taps[k][0]
                    xy[k] = sing.energy_taps[k][1]
                centre = centroid(xx, xy)
                now = taps_of(model.acc)
                sing.load = reseed_about(now[0], now[1], centre)
                sing.centre = centre

        load = sing.start is not None and cycle == sing.start + LOAD_AT
        model.end_of_cycle(cycle, row["tap_reset"], row["update_enable"])
        if load and not row["tap_reset"]:
            yx, yy = sing.load
            model.acc[2] = yx << 16
            model.acc[3] = yy << 16
        if move:
            taps = np.stack([centring.energy_taps[k] for k in range(TAPS)], axis=1)
            centring.shifts = [recentre_shift(tap_energy(taps[[0, 1]])),
                               recentre_shift(tap_energy(taps[[2, 3]]))]
            if not row["tap_reset"]:
                model.acc = moved(before_step, centring.shifts)
            centring_count = min(centring_count + 1, 0xFFFF)
            centring_events[-1][2:] = [cycle, list(centring.shifts)]
        if load:
            if count < 0xFFFF:
                count += 1
            sing.events.append((sing.start, cycle, sing.centre))
            # Restart the windows and drop beats and decisions in flight
            sing.queue = [item for item in sing.queue if item[0] > cycle]
            sing.sums = [0, 0, 0, 0]
            sing.count = 0
            sing.decisions = []

        # A counter clear wins over a count in the same cycle
        if row["counter_clear"]:
            count = 0
            centring_count = 0
        if preset is not None:
            model.acc = preset.copy()

        if samples is not None:
            model.hold_filter_taps()

            # Live controls in cycle 6 of the beat, the ring port as it was in cycle 5
            rde_cycle = min(cycle + 6, len(rows) - 1)
            ring_cycle = min(cycle + 5, len(rows) - 1)
            z, zg, power = model.beat(cycle, samples, qam=bool(beat_cfg["mode"]),
                                      rde=bool(rows[rde_cycle]["rde_enable"]),
                                      track=bool(rows[rde_cycle]["track"]),
                                      mu_cma=beat_cfg["mu_cma"], mu_rde=beat_cfg["mu_rde"],
                                      mu_qam=beat_cfg["mu_qam"],
                                      ring_valid=bool(rows[ring_cycle]["ring_valid"]),
                                      ring_offset=rows[ring_cycle]["ring_offset"])
            pending.append((cycle, row["out_beat"], z))
            centring.samples.append((cycle + TRACK_SAMPLE, bool(beat_cfg["mode"]),
                                     bool(rows[rde_cycle]["track"])))
            beats += 1
            if rings_every and (beats % rings_every == 0 or model.rde != last_rde):
                ring_checks.append((cycle + RDE_STATUS_DELAY, model.rde))
            last_rde = model.rde
            if power_every and beats % power_every == 0:
                power_checks.append((cycle + power_delay, list(model.error_power)))
            sing.queue.append((cycle + CORRELATION_ENTRY, cycle + correlation_delay,
                               beat_correlation(zg, power)))

        # Correlation windows
        arrived = [item for item in sing.queue if item[1] == cycle]
        sing.queue = [item for item in sing.queue if item[1] != cycle]
        for _, _, sums in arrived:
            total = [a + b for a, b in zip(sing.sums, sums)]
            if sing.count >= sing.window_beats(cfg["window_log2"]) - 1:
                flag = window_correlated(total, cfg["threshold"])
                sing.decisions.append((cycle + DECISION_DELAY, flag))
                sing.sums = [0, 0, 0, 0]
                sing.count = 0
            else:
                sing.sums = total
                sing.count += 1

        # Triggers
        decided = [item for item in sing.decisions if item[0] == cycle]
        sing.decisions = [item for item in sing.decisions if item[0] != cycle]
        correlated = any(flag for _, flag in decided)
        tested = sing.rows.get(cycle - ROW_DELAY)
        parallel = tested is not None and rows_parallel(*tested)
        if correlated:
            sing.correlated.append((cycle, parallel, row_correlation(tested[0]) if tested else 0.0))
        trigger = (correlated and parallel) or bool(row["fsync"])
        if load:
            sing.start = None
        elif trigger and cfg["reseed"] and sing.start is None and not centring.busy(cycle):
            sing.start = cycle
            sing.energy_taps = {}
        if move:
            centring.start = None
        centring_status.append(centring.status(centring_count))
    last = len(schedule) - 1
    outputs = []
    for cycle, tag, z in pending:
        if cycle + OUTPUT_LATENCY <= last:
            writer.output(tag, z)
            outputs.append((tag, z))
    writer.power_trace = [item for item in power_checks if item[0] <= last]

    # Ring registers hold the port of the check cycle; skip checks that a soft reset reaches
    for check, rde in ring_checks:
        reached = rows[check - RDE_STATUS_DELAY:check + 1]
        if check > last or any(row["dp_reset"] for row in reached):
            continue
        value = (rows[check]["ring_offset"] << 3) | (rows[check]["ring_valid"] << 2) | 3 * int(rde)
        writer.check(check, 6, value)
    for cycle, power in power_checks:
        if cycle > last or any(row["dp_reset"] for row in rows[cycle - power_delay:cycle + 1]):
            continue
        writer.check(cycle, 1, power[0])
        writer.check(cycle, 5, power[1])
    for cycle in recentre_checks:
        writer.check(cycle, 7, centring_status[cycle])
    if final_status:
        writer.check(last, 1, model.error_power[0])
        writer.check(last, 5, model.error_power[1])
        writer.check(last, 2, count)
        writer.check(last, 7, centring_status[last])
    writer.recentre_events = [tuple(event) for event in centring_events]
    writer.correlated = list(sing.correlated)
    writer.recentre_status = centring_status
    writer.write()
    return model, outputs, writer, sing.events


def reseed_about(tap_xx, tap_xy, centre):
    """Reflect the X taps about a given centre."""
    def neg(v):
        return 2047 if v == -2048 else -v

    yx = np.zeros((TAPS, 2), dtype=np.int64)
    yy = np.zeros((TAPS, 2), dtype=np.int64)
    for k in range(TAPS):
        m = 2 * centre - k
        if 0 <= m < TAPS:
            yy[k] = (tap_xx[m, 0], neg(tap_xx[m, 1]))
            yx[k] = (neg(tap_xy[m, 0]), tap_xy[m, 1])
    return yx, yy


def report_recentres(writer, cycles):
    """Print the model's re-centre events and its re-centre status at the given cycles."""
    print(f"gen: re-centres (trigger, start, move, shifts) {writer.recentre_events}")
    for cycle in cycles:
        value = writer.recentre_status[cycle]
        print(f"gen: cycle {cycle}: re-centre count {value >> 8}, shifts "
              f"{(value & 15) - 16 * (value >> 3 & 1)} {(value >> 4 & 15) - 16 * (value >> 7 & 1)}")


def finish(out, events, problems):
    """Write the re-centre events for the check and report the generator's problems."""
    with open(os.path.join(out, "events.json"), "w") as handle:
        json.dump([[int(e[0]), int(e[1]), int(e[2]), list(e[3])] for e in events], handle)
    for problem in problems:
        print(f"gen: {problem}")
    return 1 if problems else 0
