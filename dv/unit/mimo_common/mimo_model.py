"""Bit-accurate model of the adaptive equalizer, written from doc/mimo.rst."""

import numpy as np

TAPS = 15
HISTORY = 13
CENTRE = 7
SPIKE = 1024
ACC_FRAC = 16
ACC_MIN = -(1 << 27)
ACC_MAX = (1 << 27) - 1
RADIUS_QPSK = 524288
RADIUS_QAM = 865075
RINGS = (131072, 655360, 1179648)
RING_LOW = 393216
RING_HIGH = 917504
FILTERS = ((0, 0), (0, 1), (1, 0), (1, 1))  # (output pol, input pol) of xx, xy, yx, yy


def reduce(value, shift):
    """Mid-rise reduction 2*floor(v / 2^shift) + 1."""
    return 2 * (value >> shift) + 1


def spike_taps():
    acc = np.zeros((4, TAPS, 2), dtype=np.int64)
    acc[0, CENTRE, 0] = SPIKE << ACC_FRAC
    acc[3, CENTRE, 0] = SPIKE << ACC_FRAC
    return acc


def taps_of(acc):
    return acc >> ACC_FRAC


class MimoModel:
    """One beat at a time, with the tap loop delay counted in cycles."""

    def __init__(self, symbols_per_beat):
        self.p = symbols_per_beat
        self.log2p = int(np.log2(symbols_per_beat))
        self.samples = 2 * symbols_per_beat
        self.delay = 11 + (self.log2p + 3) // 4
        self.acc = spike_taps()
        self.root_acc = spike_taps()
        self.filter_acc = spike_taps()
        self.history = np.zeros((2, HISTORY, 2), dtype=np.int64)
        self.pending = {}
        self.error_power = [0, 0]
        self.rde = False
        index = 2 * np.arange(self.p)[:, None] + np.arange(TAPS)[None, :]
        self.window_index = index

    def soft_reset(self):
        self.acc = spike_taps()
        self.root_acc = spike_taps()
        self.history[:] = 0
        self.pending = {}
        self.error_power = [0, 0]
        self.rde = False

    def hold_filter_taps(self):
        """The filter reads leaf copies of the root copies of the accumulators, behind the
        window copies, so a beat takes the root copies loaded at the end of its own cycle."""
        self.filter_acc = self.root_acc.copy()

    def end_of_cycle(self, cycle, tap_reset, update_enable):
        """Apply what the tap and root registers take at the end of this cycle."""
        step = self.pending.pop(cycle, None)
        self.root_acc = spike_taps() if tap_reset else self.acc.copy()
        if tap_reset:
            self.acc = spike_taps()
        elif step is not None and update_enable:
            nxt = self.acc + step
            bad = (nxt < ACC_MIN) | (nxt > ACC_MAX)
            hold = bad[..., 0] | bad[..., 1]
            self.acc = np.where(hold[..., None], self.acc, nxt)

    def filter(self, ext):
        taps = taps_of(self.filter_acc)
        win = ext[:, self.window_index, :]  # pol, n, k, (re, im)
        out = np.zeros((2, self.p, 2), dtype=np.int64)
        for f, (o, i) in enumerate(FILTERS):
            c = taps[f, :, 0][None, :]
            d = taps[f, :, 1][None, :]
            a = win[i, :, :, 0]
            b = win[i, :, :, 1]
            out[o, :, 0] += np.sum(c * a - d * b, axis=1)
            out[o, :, 1] += np.sum(c * b + d * a, axis=1)
        return np.clip((out + 128) >> 8, -2048, 2047)

    @staticmethod
    def error(z, qam, rde, ring_offset=0):
        p = z[..., 0] ** 2 + z[..., 1] ** 2
        if rde:
            low = RING_LOW + ring_offset
            high = RING_HIGH + ring_offset
            rings = [ring + 3 * ring_offset for ring in RINGS]
            radius = np.where(p < low, rings[0], np.where(p < high, rings[1], rings[2]))
        else:
            radius = np.full(p.shape, RADIUS_QAM if qam else RADIUS_QPSK)
        d = radius - p
        dg = np.clip((d + 8192) >> 14, -31, 31)
        zg = reduce(z, 5)
        e = zg * dg[..., None]
        return e, dg, zg, p

    def beat(self, cycle, samples, qam=False, rde=False, track=False, mu_cma=8, mu_rde=10,
             mu_qam=10, ring_valid=True, ring_offset=0):
        """Filter one input beat (samples[pol][S][re, im]) and queue its step. An RDE beat
        needs rde_enable and the ring valid bit."""
        samples = np.asarray(samples, dtype=np.int64)
        ext = np.concatenate([self.history, samples], axis=1)
        self.history = samples[:, self.samples - HISTORY:, :].copy()
        z = self.filter(ext)
        use_rde = bool(qam and rde and ring_valid)
        self.rde = use_rde
        e, dg, zg, p = self.error(z, qam, use_rde, ring_offset)
        xg = reduce(ext, 2)
        win = xg[:, self.window_index, :]
        grad = np.zeros((4, TAPS, 2), dtype=np.int64)
        for f, (o, i) in enumerate(FILTERS):
            er = e[o, :, 0][:, None]
            ei = e[o, :, 1][:, None]
            u = win[i, :, :, 0]
            v = win[i, :, :, 1]
            grad[f, :, 0] = np.sum(er * u + ei * v, axis=0)
            grad[f, :, 1] = np.sum(ei * u - er * v, axis=0)
        if use_rde:
            mu = mu_rde
        elif qam and track:
            mu = mu_qam
        else:
            mu = mu_cma
        step = (grad << (11 - self.log2p)) >> mu
        self.pending[cycle + self.delay] = step
        for pol in range(2):
            m = int(np.sum(np.abs(dg[pol]))) << (8 - self.log2p)
            self.error_power[pol] += (m - self.error_power[pol]) >> 4
        return z, zg, p


def centroid(tap_xx, tap_xy):
    """Centre tap of the X taps' energy, as the re-seed unit rounds it."""
    energy = np.zeros(TAPS, dtype=np.int64)
    for taps in (tap_xx, tap_xy):
        energy += (taps[:, 0] >> 2) ** 2 + (taps[:, 1] >> 2) ** 2
    total = int(energy.sum())
    weighted = int(np.sum(np.arange(TAPS) * energy))
    if total == 0:
        return CENTRE
    return sum(1 for j in range(1, TAPS) if 2 * weighted >= (2 * j - 1) * total)


def recentre_shift(energy):
    """Shift in symbols of one output from its tap energies, as the re-centre sequence forms it."""
    total = int(np.sum(energy))
    distance = CENTRE * total - int(np.sum(np.arange(TAPS) * energy))
    shift = 0
    if total == 0:
        return shift
    for symbols in range(1, 4):
        if distance >= (2 * symbols - 1) * total:
            shift = symbols
        if distance <= -(2 * symbols - 1) * total:
            shift = -symbols
    return shift


def tap_energy(taps):
    """Energy of each tap over the given filters and both components, from 12-bit taps."""
    return np.sum((taps >> 2) ** 2, axis=(0, 2))


def moved(acc, shifts):
    """Accumulators of each output's filters moved by 2 * shift taps, zero filled."""
    out = np.zeros_like(acc)
    for f, (o, _) in enumerate(FILTERS):
        for k in range(TAPS):
            source = k - 2 * shifts[o]
            if 0 <= source < TAPS:
                out[f, k] = acc[f, source]
    return out


def reseed(tap_xx, tap_xy):
    """Y taps from the conjugate-reversed X taps about the centroid."""
    def neg(v):
        return 2047 if v == -2048 else -v

    c = centroid(tap_xx, tap_xy)
    yx = np.zeros((TAPS, 2), dtype=np.int64)
    yy = np.zeros((TAPS, 2), dtype=np.int64)
    for k in range(TAPS):
        m = 2 * c - k
        if 0 <= m < TAPS:
            yy[k] = (tap_xx[m, 0], neg(tap_xx[m, 1]))
            yx[k] = (neg(tap_xy[m, 0]), tap_xy[m, 1])
    return c, yx, yy


def beat_correlation(zg, power):
    """Cross and power sums of one beat, as the correlation unit forms them."""
    x = zg[0]
    y = zg[1]
    cr = int(np.sum(x[:, 0] * y[:, 0] + x[:, 1] * y[:, 1]))
    ci = int(np.sum(x[:, 1] * y[:, 0] - x[:, 0] * y[:, 1]))
    px = int(np.sum(power[0] >> 8))
    py = int(np.sum(power[1] >> 8))
    return [cr, ci, px, py]


def normalized_above(cross_re, cross_im, energy_x, energy_y, threshold):
    """Shift all four right until both energies are below 2^11 and compare the squared
    cross term against the threshold."""
    for step in (16, 8, 4, 2, 1):
        if (energy_x | energy_y) >> (10 + step):
            cross_re >>= step
            cross_im >>= step
            energy_x >>= step
            energy_y >>= step
    return 256 * (cross_re * cross_re + cross_im * cross_im) > threshold * energy_x * energy_y


def window_correlated(sums, threshold):
    """Normalize the window sums below 2^11 and compare against the threshold."""
    return normalized_above(*sums, threshold)


def row_terms(taps):
    """D, Ex and Ey of the rows at zero frequency from 12-bit taps [filter][tap][re, im]."""
    hr = [int(v) for v in np.sum(taps[..., 0], axis=1)]
    hi = [int(v) for v in np.sum(taps[..., 1], axis=1)]
    dr = hr[0] * hr[2] + hi[0] * hi[2] + hr[1] * hr[3] + hi[1] * hi[3]
    di = hi[0] * hr[2] - hr[0] * hi[2] + hi[1] * hr[3] - hr[1] * hi[3]
    ex = hr[0] ** 2 + hi[0] ** 2 + hr[1] ** 2 + hi[1] ** 2
    ey = hr[2] ** 2 + hi[2] ** 2 + hr[3] ** 2 + hi[3] ** 2
    return dr, di, ex, ey


def rows_parallel(taps, threshold):
    """Row test of the equalizer at zero frequency."""
    return normalized_above(*row_terms(taps), threshold)


def row_correlation(taps):
    """Squared normalized correlation of the two rows at zero frequency, for reports."""
    dr, di, ex, ey = row_terms(taps)
    return (dr * dr + di * di) / (ex * ey) if ex and ey else 0.0
