"""Bit-exact NumPy model of the chd_tr detector, metric, rotation and loop."""

import numpy as np

SPECTRUM_BITS = 14
PRODUCT_SHIFT = 6
MANTISSA_BITS = 15
LOG_FRAC_BITS = 16
ERROR_FRAC_BITS = 14
ERROR_MAX = 2 ** 17 - 1
PHASE_FRAC_BITS = 28
TAU_FRAC_BITS = 10
RATE_MAX = 2 ** 23 - 1
SLIP_THRESHOLD = 3 * 2 ** (PHASE_FRAC_BITS - 2)
ONE_SAMPLE = 2 ** PHASE_FRAC_BITS
QUOTIENT_BITS = 20
RATE_SCALE = 5215
COARSE_BITS = 12
RATE_LIMIT_PER_SYMBOL = 80531
SLIP_NONE, SLIP_ADVANCE, SLIP_RETARD = 0, 1, 2


def ones_magnitude(value):
    return value if value >= 0 else -value - 1


def band_bins(symbols_per_beat):
    points = 4 * symbols_per_beat
    bins = 3 * symbols_per_beat // 8
    low = points // 4 - bins // 2 + np.arange(bins)
    return low, low + points // 2


def band_edge(spectrum, symbols_per_beat):
    """Pick the band edge from a [pol][N] block spectrum."""
    low, high = band_bins(symbols_per_beat)
    return spectrum[:, low], spectrum[:, high]


def tone_sums(low, high):
    """M_ab for pairs xx, xy, yx, yy from integer complex arrays [pol][bin]."""
    tones = []
    for pol_low, pol_high in ((0, 0), (0, 1), (1, 0), (1, 1)):
        a_re = low[pol_low].real.astype(np.int64)
        a_im = low[pol_low].imag.astype(np.int64)
        b_re = high[pol_high].real.astype(np.int64)
        b_im = high[pol_high].imag.astype(np.int64)
        first = (b_re * (a_re + a_im)) >> PRODUCT_SHIFT
        second = (a_re * (-b_im - b_re)) >> PRODUCT_SHIFT
        third = (a_im * (b_re - b_im)) >> PRODUCT_SHIFT
        tones.append((int(first.sum() - third.sum()), int(first.sum() + second.sum())))
    return tones


class Detector:
    """Detector with the log-magnitude average, one call per band edge."""

    def __init__(self, metric_shift):
        self.shift = metric_shift
        self.average = 0
        self.loaded = False
        self.count = 0

    def step(self, low, high):
        tones = tone_sums(low, high)
        combined = 0
        for re, im in tones:
            combined |= ones_magnitude(re) | ones_magnitude(im)
        top = combined.bit_length() - 1
        exponent = max(0, top - (MANTISSA_BITS - 2))
        mantissa = [complex(re >> exponent, im >> exponent) for re, im in tones]
        xx, xy, yx, yy = [(int(m.real), int(m.imag)) for m in mantissa]

        def multiply(left, right):
            return (left[0] * right[0] - left[1] * right[1],
                    left[0] * right[1] + left[1] * right[0])

        first = multiply(xx, yy)
        second = multiply(xy, yx)
        det_re = first[0] - second[0]
        det_im = first[1] - second[1]
        magnitude = max(ones_magnitude(det_re), ones_magnitude(det_im))
        if magnitude == 0:
            log_magnitude = 0
            rotation = (0, 0)
        else:
            lead = magnitude.bit_length() - 1
            normalized = magnitude << (30 - lead)
            fraction = (normalized >> 14) & 0xFFFF
            log_magnitude = ((lead + 2 * exponent) << LOG_FRAC_BITS) | fraction
            rotation = ((det_re << (30 - lead)) >> 16, (det_im << (30 - lead)) >> 16)

        shift = (self.average >> LOG_FRAC_BITS) - 2 * exponent
        shift = min(max(shift, 0), 63)

        def normalize(value):
            return min(max((value << ERROR_FRAC_BITS) >> shift, -ERROR_MAX), ERROR_MAX)

        error = normalize(det_im)
        error_real = rotation[0]

        if self.loaded:
            self.average = (self.average + (log_magnitude >> self.shift)
                            - (self.average >> self.shift))
        else:
            self.average = log_magnitude
            self.loaded = True
        self.count = min(self.count + 1, 0xFFFF)
        return {
            "error": error,
            "error_real": error_real,
            "log_magnitude": log_magnitude,
            "metric": self.average,
            "metric_valid": self.count >= (1 << self.shift),
            "det": (det_re, det_im),
            "exponent": exponent,
            "rotation": rotation,
        }




class Rotation:
    """Window averages of d, their rotation average and the preload value it gives."""

    def __init__(self, symbols_per_beat):
        self.symbols_per_beat = symbols_per_beat
        self.window = 512 // symbols_per_beat
        self.window_log2 = self.window.bit_length() - 1
        self.scale_shift = 16 - (symbols_per_beat.bit_length() - 1)
        self.shift = symbols_per_beat.bit_length() - 1
        self.count = 0
        self.sum = (0, 0)
        self.previous = (0, 0)
        self.average_re = 0
        self.average_im = 0

    def step(self, sample):
        self.sum = (self.sum[0] + sample[0], self.sum[1] + sample[1])
        self.count += 1
        if self.count < self.window:
            return
        a_re, a_im = self.sum[0] >> self.window_log2, self.sum[1] >> self.window_log2
        self.count = 0
        self.sum = (0, 0)
        p_re, p_im = self.previous
        cross_re = (a_re * p_re + a_im * p_im) >> 4
        cross_im = (a_im * p_re - a_re * p_im) >> 4
        self.previous = (a_re, a_im)
        self.average_re += (cross_re >> self.shift) - (self.average_re >> self.shift)
        self.average_im += (cross_im >> self.shift) - (self.average_im >> self.shift)

    def preload(self):
        return self.preload_of((self.average_re, self.average_im))

    def preload_of(self, average):
        """Preload value for an average (real, imaginary)."""
        average_re, average_im = average
        numerator = abs(average_im)
        if average_re <= 0:
            quotient = 0
        elif numerator >= average_re:
            quotient = 2 ** QUOTIENT_BITS - 1
        else:
            quotient = (numerator << QUOTIENT_BITS) // average_re
        coarse = quotient >> (QUOTIENT_BITS - COARSE_BITS)
        square = (coarse * coarse) >> COARSE_BITS
        cube = square * coarse
        angle = quotient - (cube >> (2 * COARSE_BITS - QUOTIENT_BITS + 2))
        limit = min(self.symbols_per_beat * RATE_LIMIT_PER_SYMBOL, RATE_MAX)
        value = min((angle * RATE_SCALE) >> self.scale_shift, limit)
        return -value if average_im < 0 else value


LOCK_SHIFT = 9
LOCK_ENTER = 2048 << LOCK_SHIFT
LOCK_EXIT = 1024 << LOCK_SHIFT
LOCK_UPDATES = 64
PENDING_BLOCKS = 64


class Loop:
    """Loop filter, slip rule and lock detector, split into the unit's two stages."""

    def __init__(self, kp_shift, ki_shift):
        self.kp_shift = kp_shift
        self.ki_shift = ki_shift
        self.phase = 0
        self.rate = 0
        self.pending = False
        self.pending_blocks = 0
        self.lock_average = 0
        self.lock_count = 0
        self.locked = False

    def integrate(self, error, error_real, preload=None):
        """First stage: phase step from the old rate, then the integrator."""
        delta = self.rate + ((error << 11) >> self.kp_shift)
        self.lock_average += error_real - (self.lock_average >> LOCK_SHIFT)
        if preload is None:
            self.rate = min(max(self.rate + ((error << 10) >> self.ki_shift), -RATE_MAX),
                            RATE_MAX)
        else:
            self.rate = preload
        return delta

    def advance(self, delta):
        """Second stage: slip decision on the old phase, phase update, strobe."""
        slip = SLIP_NONE
        if not self.pending:
            if self.phase > SLIP_THRESHOLD:
                slip = SLIP_ADVANCE
            elif self.phase < -SLIP_THRESHOLD:
                slip = SLIP_RETARD
        self.phase += delta
        if slip == SLIP_ADVANCE:
            self.phase -= ONE_SAMPLE
        elif slip == SLIP_RETARD:
            self.phase += ONE_SAMPLE
        if slip != SLIP_NONE:
            self.pending = True
        return self.phase >> (PHASE_FRAC_BITS - TAU_FRAC_BITS), slip

    def update_lock(self):
        """Lock decision after an update, from the average of the real part."""
        if self.lock_average < LOCK_EXIT:
            self.lock_count = 0
            self.locked = False
        elif self.lock_average > LOCK_ENTER:
            if self.lock_count + 1 >= LOCK_UPDATES:
                self.locked = True
            self.lock_count = min(self.lock_count + 1, LOCK_UPDATES)
        else:
            self.lock_count = 0

    def disable(self):
        self.lock_count = 0
        self.locked = False

    def track_pending(self, slip_commanded, block_valid, slip_returned):
        """Pending slip after an edge: set by a slip, cleared by its block or 64 blocks."""
        if slip_commanded:
            self.pending = True
            self.pending_blocks = 0
        elif slip_returned or (block_valid and self.pending_blocks == PENDING_BLOCKS - 1):
            self.pending = False
            self.pending_blocks = 0
        elif self.pending and block_valid:
            self.pending_blocks += 1


def raised_cosine_root(frequency, roll_off=0.1, symbol_rate=0.5):
    """Root-raised-cosine magnitude at frequency in cycles per sample."""
    edge_low = (1 - roll_off) * symbol_rate / 2
    edge_high = (1 + roll_off) * symbol_rate / 2
    magnitude = np.abs(frequency)
    response = np.zeros_like(magnitude)
    response[magnitude <= edge_low] = 1.0
    band = (magnitude > edge_low) & (magnitude < edge_high)
    response[band] = np.sqrt(0.5 * (1 + np.cos(np.pi / (roll_off * symbol_rate)
                                                * (magnitude[band] - edge_low))))
    return response


def channel_signal(rng, samples, delay=0.0, offset=0.0, dgd=0.0, sop_degrees=0.0, snr_db=25.0):
    """Dual-polarization QPSK at two samples per symbol, [pol][samples] complex.

    delay in samples, offset in cycles per sample, dgd in samples."""
    symbols = samples // 2
    points = (rng.choice([-1, 1], (2, symbols)) + 1j * rng.choice([-1, 1], (2, symbols)))
    stuffed = np.zeros((2, samples), complex)
    stuffed[:, ::2] = points
    frequency = np.fft.fftfreq(samples)
    spectrum = np.fft.fft(stuffed, axis=1) * raised_cosine_root(frequency)
    angle = np.radians(sop_degrees)
    rotation = np.array([[np.cos(angle), -np.sin(angle)], [np.sin(angle), np.cos(angle)]])
    slow = np.exp(-1j * np.pi * frequency * dgd)
    fast = np.exp(1j * np.pi * frequency * dgd)
    principal = rotation.T @ spectrum
    principal = np.vstack([principal[0] * slow, principal[1] * fast])
    spectrum = rotation @ principal
    spectrum = spectrum * np.exp(-2j * np.pi * frequency * delay)
    signal = np.fft.ifft(spectrum, axis=1)
    signal = signal * np.exp(2j * np.pi * offset * np.arange(samples))
    power = np.mean(np.abs(signal) ** 2)
    noise = np.sqrt(power / 10 ** (snr_db / 10) / 2)
    signal = signal + noise * (rng.standard_normal(signal.shape)
                               + 1j * rng.standard_normal(signal.shape))
    return signal


def block_edges(signal, symbols_per_beat, blocks, scale):
    """Overlap-save blocks of N points, matched filter, band edge as integers."""
    points = 4 * symbols_per_beat
    hop = points // 2
    matched = raised_cosine_root(np.fft.fftfreq(points))
    lows, highs = [], []
    for block in range(blocks):
        window = signal[:, block * hop:block * hop + points]
        spectrum = np.fft.fft(window, axis=1) * matched * scale
        low, high = band_edge(spectrum, symbols_per_beat)
        limit = 2 ** (SPECTRUM_BITS - 1)
        quantize = lambda values: (np.clip(np.round(values.real), -limit, limit - 1)
                                   + 1j * np.clip(np.round(values.imag), -limit, limit - 1))
        lows.append(quantize(low))
        highs.append(quantize(high))
    return lows, highs
