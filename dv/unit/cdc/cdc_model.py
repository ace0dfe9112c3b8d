"""Model of the dispersion compensator, written from its specification.

The coefficient path (scale, dispersion phase, phase table, timing of the
engine) is exact. The transforms are floating point, so block outputs are
compared within a tolerance.
"""

import math

import numpy as np

SPEED_OF_LIGHT = 299792458.0
ROLL_OFF = 0.1
SLIP_NONE, SLIP_ADVANCE, SLIP_RETARD = 0, 1, 2
WAVELENGTH_BASE_PM = 1500000


def round_half_up(value):
    return int(math.floor(value + 0.5))


def scale_constant():
    return round_half_up(2 ** 28 * 1e-15 * 2 ** 86 / (2 * SPEED_OF_LIGHT * 64 ** 2))


def sine_quarter():
    return [min(2047, round_half_up(2048 * math.sin(2 * math.pi * (i + 0.5) / 1024)))
            for i in range(256)]


SINE = sine_quarter()


def rrc(normalized):
    low = (1 - ROLL_OFF) / 2
    high = (1 + ROLL_OFF) / 2
    normalized = abs(normalized)
    if normalized <= low:
        return 1.0
    if normalized >= high:
        return 0.0
    return math.sqrt(0.5 * (1 + math.cos(math.pi / ROLL_OFF * (normalized - low))))


def magnitude(points):
    """12-bit magnitude per bin, 11 fractional bits."""
    table = []
    for b in range(points):
        k = b if b < points // 2 else b - points
        table.append(round_half_up(2048 * rrc(2 * k / points)))
    return np.array(table, dtype=np.int64)


def scale_a(cd, wavelength_pm, rate_mhz, log2_points):
    """A of the specification, modulo 2^32."""
    u = rate_mhz * (WAVELENGTH_BASE_PM + wavelength_pm)
    u_high = (u >> 7) & 0xFFFFFFFF
    v_high = ((u_high * u_high) >> 24) & ((1 << 40) - 1)
    scale = ((v_high * scale_constant()) >> (16 + 2 * log2_points)) & ((1 << 36) - 1)
    step = ((abs(cd) * scale) >> 16) & 0xFFFFFFFF
    return (-step if cd < 0 else step) & 0xFFFFFFFF


def phase16(a, points):
    return np.array([((a * k * k) & 0xFFFFFFFF) >> 16 for k in range(points // 2 + 1)],
                    dtype=np.int64)


def cos_sin(q):
    quadrant, index = q >> 8, q & 0xFF
    sine, cosine = SINE[index], SINE[255 - index]
    return [(cosine, sine), (-sine, cosine), (-cosine, -sine), (sine, -cosine)][quadrant]


def centre_limit(bins, points):
    span = points // 16
    return min(max(bins, -span), span - 1)


def response(phase, tau, points, offset=None):
    """H(k) per bin from the bank phase, the delay and the centring offset."""
    log2 = int(math.log2(points))
    mags = magnitude(points)
    if offset is not None:
        mags = np.roll(mags, offset - points // 16)
    h = np.zeros(points, dtype=complex)
    for b in range(points):
        k = b if b < points // 2 else b - points
        theta = ((int(phase[abs(k)]) << 4) - ((k * tau) << (10 - log2)) - (k << 18)) & 0xFFFFF
        c, s = cos_sin(theta >> 10)
        h[b] = mags[b] / 2048 * (c + 1j * s) / 2048
    return h


def fft_latency(points):
    log2 = int(math.log2(points))
    return log2 + 3 * ((log2 - 1) // 2)


# Registers between the latched delay and the bins' multiply
TAU_TREE_CYCLES = 2


class Engine:
    """Coefficient engine: run start, busy cycles and bank swap."""

    def __init__(self, points):
        self.points = points
        self.log2 = int(math.log2(points))
        self.runs = (points // 2 + 1 + 31) // 32
        self.reset()

    def reset(self):
        self.busy_until = -1
        self.swap_at = None
        self.used = (0, 0, 0)
        self.phase = np.zeros(self.points // 2 + 1, dtype=np.int64)
        self.cd_active = 0
        self.pending = None

    def cycles(self, optics):
        return 49 + self.runs + (126 if optics else 0)

    def step(self, cycle, cd, wavelength, rate):
        """State as seen during this cycle, then the edge at its end."""
        busy = self.swap_at is not None
        if self.swap_at == cycle:
            # Swap at the end of this cycle
            self.phase, self.cd_active = self.pending
            self.swap_at = None
        elif self.swap_at is None and (cd, wavelength, rate) != self.used:
            optics = (wavelength, rate) != self.used[1:]
            self.used = (cd, wavelength, rate)
            a = scale_a(cd, wavelength, rate, self.log2)
            self.pending = (phase16(a, self.points), cd)
            self.swap_at = cycle + self.cycles(optics)
        return busy


class Compensator:
    """Cycle-level model of chd_cdc."""

    def __init__(self, symbols_per_beat):
        self.samples = 2 * symbols_per_beat
        self.points = 2 * self.samples
        self.log2 = int(math.log2(self.points))
        self.band = 3 * symbols_per_beat // 8
        self.latency = fft_latency(self.points)
        self.engine = Engine(self.points)
        self.centre_stages = self.log2 - 3
        self.cycle = 0
        self.outputs = []
        self.edges = []
        self.status = []
        self.banks = []
        self.clear()

    def clear(self):
        self.previous = np.zeros((2, self.samples), dtype=complex)
        self.tau = 0
        self.slip = SLIP_NONE
        # Strobes wait out the two registers of the delay tree
        self.strobes = [None] * TAU_TREE_CYCLES
        # Handover registers of the centre search, then the shifter's offset
        self.freq = 0
        self.up_limit = 0
        self.down_limit = 0
        self.bins = 0
        self.up = False
        self.down = False
        self.limited = 0
        self.follow = False
        self.centre = 0
        self.offsets = {}
        self.offset = self.points // 16
        self.blocks = {}
        self.outputs = [o for o in self.outputs if o[0] < self.cycle]
        self.edges = [e for e in self.edges if e[0] < self.cycle]
        self.engine.reset()

    def step(self, valid, samples, reset, cd, wavelength, rate, strobe, tau, slip,
             centre=0, freq=0, track=0):
        """One cycle. samples is (2, S) complex integers."""
        c = self.cycle
        if reset:
            self.outputs = [o for o in self.outputs if o[0] < c]
            self.edges = [e for e in self.edges if e[0] < c]
            self.status.append((c, self.engine.swap_at is not None, self.engine.cd_active,
                                self.centre))
            self.banks.append((c, self.engine.phase))
            self.clear()
            self.cycle += 1
            return

        # Block at the first response stage
        block = self.blocks.pop(c, None)
        if block is not None:
            block["tau"] = self.tau
            block["slip"] = self.slip
            # The applied table trails the offset register by the shifter stages
            block["offset"] = self.offsets.get(c - 1 - self.centre_stages, self.points // 16)
            self.slip = SLIP_NONE
        # Bank read one cycle later
        block_h1 = self.blocks.pop(("h1", c), None)
        if block_h1 is not None:
            self.finish(block_h1, self.engine.phase)

        cd_active = self.engine.cd_active
        self.banks.append((c, self.engine.phase))
        busy = self.engine.step(c, cd, wavelength, rate)
        self.status.append((c, busy, cd_active, self.centre))

        if block is not None:
            self.blocks[("h1", c + 1)] = block
        self.strobes.append((tau, slip) if strobe else None)
        taken = self.strobes.pop(0)
        if taken is not None:
            self.tau = taken[0]
            if taken[1] != SLIP_NONE:
                self.slip = taken[1]
        # Centre handover, in register order from the centre back to the sampled frequency
        centre_now = self.centre
        self.offsets[c] = self.offset
        span = self.points // 16
        self.offset = centre_now + span
        if not centre:
            self.centre = 0
        elif track and self.follow:
            self.centre = self.limited
        self.follow = self.up or self.down
        self.limited = centre_limit(self.bins, self.points)
        self.up = self.freq > self.up_limit
        self.down = self.freq < self.down_limit
        half = 24 - self.log2
        self.bins = (self.freq + (1 << half)) >> (half + 1)
        self.up_limit = (4 * centre_now + 3) << (half - 1)
        self.down_limit = (4 * centre_now - 3) << (half - 1)
        if valid:
            self.freq = freq
        if valid:
            x = np.concatenate([self.previous, samples], axis=1)
            self.previous = samples.copy()
            self.blocks[c + 1 + self.latency] = {"x": x, "taken": c}
        self.cycle += 1

    def finish(self, block, phase):
        h0 = block["taken"] + 1 + self.latency
        h = response(phase, block["tau"], self.points, block["offset"])
        spectrum = np.fft.fft(8 * block["x"], axis=1) / 2 ** ((self.log2 + 1) // 2)
        compensated = spectrum * h[None, :]
        low = [self.points // 4 - self.band // 2 + i for i in range(self.band)]
        high = [b + self.points // 2 for b in low]
        self.edges.append((h0 + 7, compensated[:, low], compensated[:, high]))
        time = np.fft.ifft(compensated, axis=1) * self.points / 2 ** (self.log2 // 2) / 8
        window = {SLIP_NONE: self.samples, SLIP_ADVANCE: self.samples + 1,
                  SLIP_RETARD: self.samples - 1}[block["slip"]]
        out = np.zeros((2, self.samples + 1), dtype=complex)
        out[:, :window] = time[:, self.points - window:]
        self.outputs.append((h0 + 8 + self.latency, block["taken"], block["slip"], out))
