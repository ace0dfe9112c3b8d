"""Demapper model for the unit tests."""

import numpy as np

QAM_UNIT = 256
SCALE_BITS = 20
SCALE_MAX = (1 << SCALE_BITS) - 1
SCALE_DEFAULT = 16384
ENERGY_MAX = (1 << 32) - 1
LLR_MAX = 31
KNOWN_LEVEL = [512, 768]
VARIANCE_DIVISOR = [3056, 6876]


def metrics(x, mode):
    """Metrics of the four bit positions of one component pair."""
    x = np.asarray(x, dtype=np.int64)
    if mode == 0:
        return x, np.zeros_like(x)
    two = 2 * QAM_UNIT
    sign = np.where(x > two, 2 * x - two, np.where(x < -two, 2 * x + two, x))
    level = np.abs(x) - two
    return sign, level


def scale_llr(metric, scale, mode):
    shift = 18 if mode == 1 else 17
    product = np.asarray(metric, dtype=np.int64) * int(scale)
    magnitude = (np.abs(product) + (1 << (shift - 1))) >> shift
    magnitude = np.minimum(magnitude, LLR_MAX)
    magnitude = np.where(magnitude == 0, 1, magnitude)
    return np.where(product < 0, -magnitude, magnitude)


def beat_llr(re, im, mask, mode, scale):
    """LLRs [index][pol][position] of one beat."""
    pols, symbols = re.shape
    out = np.zeros((symbols, pols, 4), dtype=np.int64)
    for pol in range(pols):
        sign_i, level_i = metrics(re[pol], mode)
        sign_q, level_q = metrics(im[pol], mode)
        out[:, pol, 0] = scale_llr(sign_i, scale, mode)
        out[:, pol, 1] = scale_llr(sign_q, scale, mode)
        if mode == 1:
            out[:, pol, 2] = scale_llr(level_i, scale, mode)
            out[:, pol, 3] = scale_llr(level_q, scale, mode)
    out[~mask.astype(bool)] = 0
    return out


def beat_energy(re, im, pilot, reference, mode):
    level = KNOWN_LEVEL[mode]
    total = 0
    for pol in range(re.shape[0]):
        ref_re = np.where((reference[pol] == 0) | (reference[pol] == 3), level, -level)
        ref_im = np.where((reference[pol] == 0) | (reference[pol] == 1), level, -level)
        err_re = np.minimum(np.abs(re[pol] - ref_re), 2047)
        err_im = np.minimum(np.abs(im[pol] - ref_im), 2047)
        total += int(np.sum(np.where(pilot.astype(bool), err_re * err_re + err_im * err_im, 0)))
    return total


def scale_from_energy(energy):
    if energy == 0:
        return SCALE_MAX
    return min(SCALE_MAX, (764 << 28) // energy)


def variance_from_energy(energy, mode):
    return min(65535, energy // VARIANCE_DIVISOR[mode])


class Demapper:
    """Beat-by-beat demapper state as the design document describes it."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.scale = SCALE_DEFAULT
        self.pending = None
        self.energy = 0
        self.started = False
        self.energy_mode = 0
        self.variance = 0
        self.variance_valid = False

    def beat(self, re, im, mask, pilot, reference, sf_start, mode):
        if sf_start and self.pending is not None:
            self.scale = self.pending
            self.pending = None
        llr = beat_llr(re, im, mask, mode, self.scale)
        energy = beat_energy(re, im, pilot, reference, mode)
        if sf_start:
            if self.started:
                self.pending = scale_from_energy(self.energy)
                self.variance = variance_from_energy(self.energy, self.energy_mode)
                self.variance_valid = True
            self.energy = energy
            self.started = True
            self.energy_mode = mode
        else:
            self.energy = min(ENERGY_MAX, self.energy + energy)
        return llr
