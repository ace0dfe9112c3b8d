"""Bit-exact NumPy model of the carrier recovery units."""

import math

import numpy as np

GAIN_INVERSE = 39797

# Instance settings: vectoring, width, stages, phase width, guard, angle guard, compensate
FOE_POLAR = (True, 13, 14, 12, 5, 4, True)
FOE_COARSE = (True, 14, 20, 20, 8, 4, False)
CPR_PHASOR = (False, 10, 10, 12, 2, 3, False)
CPR_ANGLE = (True, 15, 14, 16, 4, 2, False)
CPR_OUTPUT = (False, 13, 14, 12, 5, 4, True)

PHASOR_INPUT = 291
INNER_LIMIT = 586
OUTER_LIMIT = 948
PAIR_LIMIT = 3584
COARSE_GAIN = 1.64676
COARSE_MAX_LOG2 = 15
COARSE_UNREACHABLE = 8192


def wrap(value, bits):
    """Reduce into the signed range of the given width."""
    value = np.asarray(value, dtype=np.int64)
    half = np.int64(1) << (bits - 1)
    return ((value + half) & ((np.int64(1) << bits) - 1)) - half


def saturate(value, bits):
    top = (1 << (bits - 1)) - 1
    return np.clip(np.asarray(value, dtype=np.int64), -top - 1, top)


def arctan_table(stages, z_width):
    return [int(math.floor(math.atan(2.0 ** -i) / (2 * math.pi) * 2.0 ** z_width + 0.5))
            for i in range(stages)]


def cordic_gain(stages):
    gain = 1.0
    for i in range(stages):
        gain *= math.sqrt(1 + 2.0 ** (-2 * i))
    return gain


def cordic(x, y, z, settings):
    """Return (out_x, out_y, out_z) of chd_cordic for integer arrays."""
    vectoring, width, stages, phase_width, guard, angle_guard, compensate = settings
    x_width = width + 2 + guard
    z_width = phase_width + angle_guard
    x = np.asarray(x, dtype=np.int64) << guard
    y = np.asarray(y, dtype=np.int64) << guard
    z = wrap(np.asarray(z, dtype=np.int64) << angle_guard, z_width)

    # Pre-rotation
    if vectoring:
        flip = x < 0
    else:
        flip = ((z >> (z_width - 1)) & 1) != ((z >> (z_width - 2)) & 1)
    x = np.where(flip, -x, x)
    y = np.where(flip, -y, y)
    z = wrap(np.where(flip, z + (1 << (z_width - 1)), z), z_width)

    # Micro-rotations
    for i, step in enumerate(arctan_table(stages, z_width)):
        ccw = (y < 0) if vectoring else (z >= 0)
        x_next = np.where(ccw, x - (y >> i), x + (y >> i))
        y_next = np.where(ccw, y + (x >> i), y - (x >> i))
        z = wrap(np.where(ccw, z - step, z + step), z_width)
        x = wrap(x_next, x_width)
        y = wrap(y_next, x_width)

    # Output rounding
    if compensate:
        shift = 16 + guard
        x = (x * GAIN_INVERSE + (1 << (shift - 1))) >> shift
        y = (y * GAIN_INVERSE + (1 << (shift - 1))) >> shift
    elif guard > 0:
        x = (x + (1 << (guard - 1))) >> guard
        y = (y + (1 << (guard - 1))) >> guard
    if angle_guard > 0:
        z = (z + (1 << (angle_guard - 1))) >> angle_guard
    z = z & ((1 << phase_width) - 1)
    return saturate(x, width), saturate(y, width), z


def cordic_latency(settings):
    return settings[2] + (3 if settings[6] else 2)


# chd_foe

def foe_polar(re, im):
    """Polar form of symbols: returns (mag, phase)."""
    mag, _, phase = cordic(re, im, np.zeros_like(np.asarray(re)), FOE_POLAR)
    return mag & 0xFFF, phase


def ring_usable(mag):
    mag = np.asarray(mag)
    return (mag < INNER_LIMIT) | (mag > OUTER_LIMIT)


def phasor_table():
    angle = 2 * np.pi * (np.arange(256) + 0.375) / 256
    cos = np.floor(511 * np.cos(angle) + 0.5).astype(np.int64)
    sin = np.floor(511 * np.sin(angle) + 0.5).astype(np.int64)
    return cos, sin


def coarse_threshold(p, log2):
    """Acceptance threshold on the coarse CORDIC magnitude for a 2^log2-beat window."""
    shift = max(0, int(math.log2(2 * p)) - 4)
    value = math.ceil(16.0 * 511.0 * COARSE_GAIN * math.sqrt(2.0 * p * 2.0 ** log2)
                      / (2.0 ** shift * 2.0 ** log2))
    return min(value, COARSE_UNREACHABLE)


def coarse_beat_sums(mag, phase, previous_mag, previous_phase, qam):
    """Shifted phasor sums of each beat, as added to the accumulators."""
    beats, pols, p = phase.shape
    cos, sin = phasor_table()
    shift = max(0, int(np.log2(pols * p)) - 4)
    last_phase = np.concatenate([np.asarray(previous_phase, dtype=np.int64)[None, :],
                                 phase[:-1, :, -1]], axis=0)
    last_usable = np.concatenate([ring_usable(previous_mag)[None, :],
                                  ring_usable(mag[:-1, :, -1])], axis=0)
    prev_phase = np.concatenate([last_phase[:, :, None], phase[:, :, :-1]], axis=2)
    prev_usable = np.concatenate([last_usable[:, :, None], ring_usable(mag[:, :, :-1])], axis=2)
    delta = ((phase - prev_phase) * 4) & 0xFFF
    if qam:
        usable = ring_usable(mag) & prev_usable
    else:
        usable = np.ones_like(delta, dtype=bool)
    index = delta >> 4
    sum_x = np.where(usable, cos[index], 0).sum(axis=(1, 2)) >> shift
    sum_y = np.where(usable, sin[index], 0).sum(axis=(1, 2)) >> shift
    return sum_x.astype(np.int64), sum_y.astype(np.int64)


def coarse_estimate(mag, phase, previous_mag, previous_phase, qam, beats_log2):
    """Coarse frequency from the polar beats that follow a coarse load.

    mag and phase have shape (beats, pols, P); previous_* hold the last symbol
    per polarization of the beat before the first. Windows of 2^j beats,
    j = beats_log2 ... 15, are tested in turn, and a round that ends without a
    pass starts again from an empty accumulator. Returns (estimate, j, index of
    the last beat of the window) for the first window that passes, or None if
    none passes within the beats given.
    """
    _, _, p = phase.shape
    sum_x, sum_y = coarse_beat_sums(mag, phase, previous_mag, previous_phase, qam)
    start = 0
    while True:
        total_x = np.cumsum(sum_x[start:start + (1 << COARSE_MAX_LOG2)])
        total_y = np.cumsum(sum_y[start:start + (1 << COARSE_MAX_LOG2)])
        for log2 in range(beats_log2, COARSE_MAX_LOG2 + 1):
            length = 1 << log2
            if length > len(total_x):
                return None
            norm_x = int(wrap(int(total_x[length - 1]) >> log2, 14))
            norm_y = int(wrap(int(total_y[length - 1]) >> log2, 14))
            magnitude, _, angle = cordic([norm_x], [norm_y], [0], FOE_COARSE)
            if 0 <= int(magnitude[0]) and int(magnitude[0]) >= coarse_threshold(p, log2):
                return int(wrap(angle[0], 20)) * 4, log2, start + length - 1
        start += 1 << COARSE_MAX_LOG2


def nco_rotations(freqs, p):
    """Per-beat symbol rotations for a run of beats starting at theta 0."""
    theta = 0
    rotations = []
    n = np.arange(p, dtype=np.int64)
    for freq in freqs:
        offsets = (freq * n) & 0xFFFFFF
        symbol = (theta + offsets + (1 << 11)) & 0xFFFFFF
        rotations.append(symbol >> 12)
        theta = (theta + ((freq * p) & 0xFFFFFF)) & 0xFFFFFF
    return rotations


# chd_cpr

def cpr_quarters(mag, phase, qam):
    """Quarter sums of the fourth-power phasors of one beat."""
    usable = np.ones_like(mag, dtype=bool) if not qam else ring_usable(mag)
    x_in = np.where(usable, PHASOR_INPUT, 0)
    px, py, _ = cordic(x_in, np.zeros_like(x_in), (np.asarray(phase) * 4 + 2048) & 0xFFF,
                       CPR_PHASOR)
    return px.reshape(-1, 4).sum(axis=1), py.reshape(-1, 4).sum(axis=1)


RING_RADII = (256 * math.sqrt(2), 256 * math.sqrt(10), 256 * math.sqrt(18))


def bps_tables():
    k = np.arange(128)
    angle = 2 * np.pi * (4 * k + 2) / 4096
    return np.stack([np.floor(r * np.cos(angle) / 4 + 0.5).astype(np.int64) for r in RING_RADII])


BPS_TABLES = bps_tables()


def bps_score(mag, phase, test):
    """Score of symbols (mag, phase) at test phases; broadcasts."""
    mag = np.asarray(mag, dtype=np.int64)
    offset = (np.asarray(phase, dtype=np.int64) - test) & 0x3FF
    ring = np.where(mag < INNER_LIMIT, 0, np.where(mag > OUTER_LIMIT, 2, 1))
    nearest = np.where(ring != 1, 512, np.where(offset >= 512, 814, 210))
    step = offset - nearest
    index = np.where(step >= 0, step >> 2, (-step - 1) >> 2)
    weight = BPS_TABLES[ring, index]
    scaled = np.minimum(mag, 2047) >> 3
    return np.minimum((scaled * weight) >> 7, 511)


def bps_estimates(ext_mag, ext_phase, blocks):
    """Sub-block estimates from the extended symbols (12 before, P, 12 after)."""
    estimates = []
    coarse_tests = 64 * np.arange(16) - 512
    for b in range(blocks):
        mag = ext_mag[8 * b:8 * b + 32]
        phase = ext_phase[8 * b:8 * b + 32]
        coarse = bps_score(mag[None, :], phase[None, :], coarse_tests[:, None]).sum(axis=1)
        first = int(np.argmax(coarse))
        fine_tests = 64 * first + 8 * np.arange(8) - 544
        fine = bps_score(mag[None, :], phase[None, :], fine_tests[:, None]).sum(axis=1)
        second = int(np.argmax(fine))
        best = int(wrap(64 * first + 8 * second - 544, 10))
        estimates.append(best * 16)
    return np.array(estimates, dtype=np.int64)


class CprPol:
    """chd_cpr state for one polarization."""

    def __init__(self, p):
        self.p = p
        self.reset()

    def reset(self):
        self.held = None
        self.tail_mag = np.zeros(12, dtype=np.int64)
        self.tail_phase = np.zeros(12, dtype=np.int64)
        self.tail_x = np.zeros(3, dtype=np.int64)
        self.tail_y = np.zeros(3, dtype=np.int64)
        self.last_estimate = 0
        self.last_difference = 0
        self.last_pair = 0
        self.carry = 0

    def loop_reset(self):
        self.last_estimate = 0
        self.carry = 0

    def marginal(self, difference, restart):
        """Flags of the pair of differences whose sum is the largest of its neighbours', at
        the sub-block of the larger difference. The last pair of a beat has no right
        neighbour, and a restarted first difference counts as zero."""
        current = difference.copy()
        if restart:
            current[0] = 0
        preceding = np.concatenate([[0 if restart else self.last_difference], current[:-1]])
        pair = np.abs(current + preceding)
        left = np.concatenate([[0 if restart else self.last_pair], pair[:-1]])
        right = np.concatenate([pair[1:], [0]])
        peak = (pair >= PAIR_LIMIT) & (pair >= left) & (pair > right)
        size = np.abs(current)
        earlier = np.concatenate([[False], size[:-1] > size[1:]])
        flag = peak & ~earlier
        flag[:-1] |= peak[1:] & earlier[1:]
        self.last_difference = int(current[-1])
        self.last_pair = int(pair[-1])
        return flag

    def push(self, mag, phase, qam, restart=False):
        """Present one beat; returns (symbols, advance) of the released beat or None.

        restart applies a loop reset to the released beat: it unwraps from
        e(-1) = 0 and C = 0 and reports its advance without the first step.
        """
        qx, qy = cpr_quarters(mag, phase, qam)
        result = None
        if self.held is not None:
            hmag, hphase, hx, hy = self.held
            ex = np.concatenate([self.tail_x, hx, qx[:3]])
            ey = np.concatenate([self.tail_y, hy, qy[:3]])
            blocks = self.p // 8
            wx = np.array([ex[2 * b:2 * b + 8].sum() for b in range(blocks)])
            wy = np.array([ey[2 * b:2 * b + 8].sum() for b in range(blocks)])
            if qam:
                ext_mag = np.concatenate([self.tail_mag, hmag, np.asarray(mag)[:12]])
                ext_phase = np.concatenate([self.tail_phase, hphase, np.asarray(phase)[:12]])
                estimate = wrap(bps_estimates(ext_mag, ext_phase, blocks), 14)
            else:
                _, _, angle = cordic(wx, wy, np.zeros_like(wx), CPR_ANGLE)
                estimate = wrap(wrap(angle, 16) >> 2, 14)
            if restart:
                self.last_estimate = 0
                self.carry = 0
            previous = np.concatenate([[self.last_estimate], estimate[:-1]])
            difference = wrap(estimate - previous, 14)

            marginal = self.marginal(difference, restart)
            prefix = np.cumsum(difference)
            unwrapped = (self.carry + prefix) & 0xFFFF
            self.carry = int(unwrapped[-1])
            self.last_estimate = int(estimate[-1])
            rotation = (((unwrapped + 8) & 0xFFFF) >> 4).repeat(8)
            corrected = (hphase - rotation) & 0xFFF
            x, y, _ = cordic(hmag, np.zeros_like(hmag), corrected, CPR_OUTPUT)
            advance = int(prefix[-1] - prefix[0]) if restart else int(prefix[-1])
            result = (saturate(x, 12), saturate(y, 12), advance, unwrapped, marginal)
            self.tail_x = hx[-3:].copy()
            self.tail_y = hy[-3:].copy()
            self.tail_mag = np.asarray(hmag)[-12:].copy()
            self.tail_phase = np.asarray(hphase)[-12:].copy()
        else:
            self.tail_x = np.zeros(3, dtype=np.int64)
            self.tail_y = np.zeros(3, dtype=np.int64)
            self.tail_mag = np.zeros(12, dtype=np.int64)
            self.tail_phase = np.zeros(12, dtype=np.int64)
        self.held = (np.asarray(mag), np.asarray(phase), qx, qy)
        return result


def cpr_slope(advance_x, advance_y):
    value = (advance_x + advance_y) >> 1
    return int(max(-32767, min(32767, value)))
