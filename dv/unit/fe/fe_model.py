"""Cycle-level model of the front end, written from its specification."""

import collections

import numpy as np

LANES = 4
TAPS = 8
OUTPUT_DELAY = 12

# Orthogonalizer floor of PI per sample, step width and lower bound of a
POWER_FLOOR = 4
STEP_BITS = 17
A_LOW = 1 << 18


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def clamp(value, bits, counts=None, name=None):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    if counts is not None:
        counts[f"{name} high"] += int(np.sum(value > high))
        counts[f"{name} low"] += int(np.sum(value < low))
    return np.clip(value, low, high)


def default_config():
    taps = np.zeros((LANES, TAPS), dtype=np.int64)
    taps[:, 3] = 256
    return {
        "dc_enable": 1,
        "dc_leak_shift": 10,
        "gain": np.full(LANES, 256, dtype=np.int64),
        "skew_tap": taps,
        "gsop_enable": 1,
    }


class FrontEnd:
    """Feed one cycle at a time; read outputs, power pulses and counters."""

    def __init__(self, samples):
        self.samples = samples
        self.log2 = int(np.log2(samples))
        self.outputs = []
        self.powers = []
        self.cycle = 0
        self.saturations = collections.Counter()
        self.reset_state()

    def reset_state(self):
        self.in_beat = 0
        self.dc = np.zeros(LANES, dtype=np.int64)
        self.a = np.full(2, 1 << 20, dtype=np.int64)
        self.b = np.zeros(2, dtype=np.int64)
        self.average = np.zeros(2, dtype=np.int64)
        self.primed = np.zeros(2, dtype=bool)
        self.history = np.zeros((LANES, TAPS - 1), dtype=np.int64)
        self.clip = np.zeros(LANES, dtype=np.int64)
        self.events = []
        self.in_flight = {}

    def front(self, x, config):
        """DC removal, gain and skew filter of one beat."""
        filtered = np.zeros((LANES, self.samples), dtype=np.int64)
        for lane in range(LANES):
            applied = round_shift(int(self.dc[lane]), 14) if config["dc_enable"] else 0
            level = 4 * x[lane] - applied
            gained = clamp(round_shift(level * int(config["gain"][lane]), 8), 12,
                           self.saturations, "gain")
            window = np.concatenate([self.history[lane], gained])
            self.history[lane] = gained[-(TAPS - 1):]
            total = np.zeros(self.samples, dtype=np.int64)
            for tap in range(TAPS):
                start = TAPS - 1 - tap
                total += int(config["skew_tap"][lane][tap]) * window[start:start + self.samples]
            filtered[lane] = clamp(round_shift(total, 8), 12, self.saturations, "skew filter")
        return filtered

    def gsop(self, filtered, enable, coef):
        out = np.zeros((2, self.samples, 2), dtype=np.int64)
        for pol in range(2):
            i_in = filtered[2 * pol]
            q_in = filtered[2 * pol + 1]
            a_coef = (int(coef[0][pol]) >> 10) if enable else 1024
            b_coef = (int(coef[1][pol]) >> 10) if enable else 0
            out[pol, :, 0] = clamp(round_shift(i_in, 1), 10, self.saturations, "output I")
            out[pol, :, 1] = clamp(round_shift(a_coef * q_in + b_coef * i_in, 11), 10,
                                   self.saturations, "output Q")
        return out

    def step(self, valid, x=None, reset=False, clear=False, config=None):
        c = self.cycle

        # Coefficients of the beat taken eight cycles ago
        beat = self.in_flight.get(c - 8)
        if beat is not None:
            beat["coef"] = (self.a.copy(), self.b.copy())

        # Orthogonalizer stage of the beat taken nine cycles ago
        beat = self.in_flight.get(c - 9)
        if beat is not None:
            taken = c - 9
            beat["out"] = self.gsop(beat["filtered"], beat["config"]["gsop_enable"],
                                    beat["coef"])
            self.events.append((taken + OUTPUT_DELAY - 1, "output", beat))
            self.events.append((taken + 14 + self.log2, "reference", beat))
            self.events.append((taken + 15 + self.log2, "gsop", beat))

        # Front stages of the beat taken in the previous cycle
        beat = self.in_flight.get(c - 1)
        if beat is not None:
            beat["filtered"] = self.front(beat["x"], beat["config"])
            self.events.append((c - 1 + self.log2 + 1, "dc", beat))
            self.events.append((c - 1 + self.log2 + 1, "clip", beat))
            self.events.append((c - 1 + self.log2 + 3, "power", beat))

        # Take a beat
        if valid and not reset:
            rail = (x == -128) | (x == 127)
            self.in_flight[c] = {
                "taken": c,
                "x": x.astype(np.int64),
                "config": config,
                "tag": self.in_beat,
                "rail": rail.sum(axis=1),
                "clipped": bool(rail.any()),
            }
            self.in_beat = (self.in_beat + 1) & 0xFFFF

        # Edge at the end of this cycle
        due = [e for e in self.events if e[0] == c]
        self.events = [e for e in self.events if e[0] != c]
        if reset:
            # Valid outputs are held low during the reset
            self.outputs = [o for o in self.outputs if o[0] != c]
            self.powers = [p for p in self.powers if p[0] != c]
            self.reset_state()
        else:
            # The normalization is taken before this edge's updates
            due.sort(key=lambda event: event[1] != "reference")
            for _, kind, beat in due:
                self.apply(kind, beat)
        if clear:
            self.clip[:] = 0
        self.in_flight = {k: v for k, v in self.in_flight.items() if k > c - 10}
        self.cycle += 1

    def apply(self, kind, beat):
        config = beat["config"]
        if kind == "output":
            self.outputs.append((beat["taken"] + OUTPUT_DELAY, beat["tag"], beat["out"]))
        elif kind == "power":
            total = int((beat["x"] ** 2).sum())
            self.powers.append((beat["taken"] + self.log2 + 4,
                                (total * 256) >> (self.log2 + 2)))
        elif kind == "clip":
            self.clip = np.minimum(self.clip + beat["rail"], 65535)
        elif kind == "dc":
            for lane in range(LANES):
                if not config["dc_enable"]:
                    self.dc[lane] = 0
                elif not beat["clipped"]:
                    mean = int(beat["x"][lane].sum()) << (16 - self.log2)
                    shift = config["dc_leak_shift"]
                    self.dc[lane] += (mean >> shift) - (int(self.dc[lane]) >> shift)
        elif kind == "reference":
            beat["reference"] = [int(self.average[pol]) if self.primed[pol] else None
                                 for pol in range(2)]
        elif kind == "gsop":
            for pol in range(2):
                if not config["gsop_enable"]:
                    self.a[pol] = 1 << 20
                    self.b[pol] = 0
                    self.average[pol] = 0
                    self.primed[pol] = False
                    continue
                if beat["clipped"]:
                    continue
                i_out = beat["out"][pol, :, 0] >> 2
                q_out = beat["out"][pol, :, 1] >> 2
                power_i = int((i_out * i_out).sum())
                cross = int((i_out * q_out).sum())
                power_q = int((q_out * q_out).sum())
                if power_i < POWER_FLOOR * self.samples:
                    continue
                reference = beat["reference"][pol]
                if reference is None:
                    reference = power_i
                exponent = max(reference.bit_length() - 1, 0)
                step_b = self.limit_step("b", (cross << 14) >> exponent)
                step_a = self.limit_step("a", ((power_i - power_q) << 13) >> exponent)
                self.b[pol] = self.bound_state("b", int(self.b[pol]) - step_b, -(1 << 21))
                self.a[pol] = self.bound_state("a", int(self.a[pol]) + step_a, A_LOW)
                self.average[pol] = power_i
                self.primed[pol] = True

    def limit_step(self, name, step):
        """sat_17 of a step, counting raw steps that do not fit 24 bits."""
        if step >= 1 << 23:
            self.saturations[f"{name} step positive, past 24 bits"] += 1
        elif step < -(1 << 23):
            self.saturations[f"{name} step negative, past 24 bits"] += 1
        return int(clamp(step, STEP_BITS, self.saturations, f"{name} step"))

    def bound_state(self, name, value, low):
        """Clamp a state to low and 2^21 - 1, counting each bound reached."""
        high = (1 << 21) - 1
        if value > high:
            self.saturations[f"{name} high"] += 1
        elif value < low:
            self.saturations[f"{name} low"] += 1
        return min(high, max(low, value))
