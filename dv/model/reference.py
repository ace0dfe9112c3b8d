# Floating-point reference model of the receiver chain

import math
import pathlib
import sys

import numpy as np

import channel
import framing
import vectors

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "rtl" / "gen"))
import gen_mon_band_pkg  # noqa: E402

SPEED_OF_LIGHT = 299792458.0


def wrap(value, period):
    """Wrap into [-period / 2, period / 2)."""
    return (value + period / 2) % period - period / 2


class FrontEnd:
    """chd_fe: DC removal, gain, skew filter and Gram-Schmidt per beat."""

    def __init__(self, samples, gain=(256, 256, 256, 256), dc_leak_shift=10, gsop=True):
        self.samples = samples
        self.gain = np.array(gain, dtype=float) / 256
        self.leak = 2.0 ** -dc_leak_shift
        self.gsop = gsop
        self.dc = np.zeros(4)
        self.taps = np.zeros((4, 8))
        self.taps[:, 3] = 1.0
        self.history = np.zeros((4, 7))
        self.a = np.ones(2)
        self.b = np.zeros(2)
        self.reference = [[0.0, 0.0], [0.0, 0.0]]
        self.power = 0.0

        # A beat's update is first used by the beat taken L2 + 1 beats later for the DC estimate
        # and L2 + 8 beats later for the orthogonalizer, with L2 = log2(S)
        log2_samples = int(math.log2(samples))
        self.dc_delay = log2_samples + 1
        self.gsop_delay = log2_samples + 8
        self.dc_in_use = self.dc.copy()
        self.gsop_in_use = (self.a.copy(), self.b.copy())
        self.dc_in_flight = []
        self.gsop_in_flight = []

    def process(self, lanes):
        """lanes (4, S) of ADC codes; returns (2, S) complex in output LSBs."""
        raw = lanes.astype(float)
        clipped = np.any((lanes == -128) | (lanes == 127))

        # Remove DC and apply gain, in output LSBs of half an ADC LSB
        centred = 2 * (raw - self.dc_in_use[:, None])
        if not clipped:
            self.dc += self.leak * (raw.mean(axis=1) - self.dc)
        gained = np.clip(centred * self.gain[:, None], -2048, 2047)

        # Skew filter with the previous beat as history
        extended = np.concatenate((self.history, gained), axis=1)
        filtered = np.empty_like(gained)
        for lane in range(4):
            filtered[lane] = np.convolve(extended[lane], self.taps[lane], mode="valid")
        self.history = extended[:, -7:]
        filtered = np.clip(filtered, -2048, 2047)

        # Orthogonalize each polarization and update once per beat above the power floor
        # The floor of 4 per sample on the top eight bits is 64 per sample in output LSBs.
        out = np.empty((2, self.samples), dtype=complex)
        a_in_use, b_in_use = self.gsop_in_use
        for pol in range(2):
            in_phase = np.clip(filtered[2 * pol], -512, 511)
            quadrature = np.clip(a_in_use[pol] * filtered[2 * pol + 1]
                                 + b_in_use[pol] * filtered[2 * pol], -512, 511)
            out[pol] = in_phase + 1j * quadrature
            power_i = np.sum(in_phase ** 2)
            if self.gsop and not clipped and power_i >= 64 * self.samples:
                # Normalize by the power of the updating beat before the previous one
                reference = self.reference[pol][0] or power_i
                scale = 2.0 ** math.floor(math.log2(reference))
                cross = np.sum(in_phase * quadrature)
                power_q = np.sum(quadrature ** 2)
                step_b = np.clip(cross * 2 ** -6 / scale, -1 / 16, 1 / 16)
                step_a = np.clip((power_i - power_q) * 2 ** -7 / scale, -1 / 16, 1 / 16)
                self.b[pol] = np.clip(self.b[pol] - step_b, -2, 2)
                self.a[pol] = np.clip(self.a[pol] + step_a, 0.25, 2)
                self.reference[pol] = [self.reference[pol][1], power_i]
        self.power = float(np.sum(raw ** 2) / (4 * self.samples))

        # Send the updated estimates through their loop delays
        self.dc_in_flight.append(self.dc.copy())
        if len(self.dc_in_flight) >= self.dc_delay:
            self.dc_in_use = self.dc_in_flight.pop(0)
        self.gsop_in_flight.append((self.a.copy(), self.b.copy()))
        if len(self.gsop_in_flight) >= self.gsop_delay:
            self.gsop_in_use = self.gsop_in_flight.pop(0)
        return out


class Dispersion:
    """chd_cdc: overlap-save with H = M exp(j 2 pi (phi(|k|) - k tau / N - k / 4))."""

    def __init__(self, samples, cd_ps_nm, sample_rate_hz=128e9, wavelength_nm=1550.0,
                 bulk_delay=None):
        self.samples = samples
        self.points = 2 * samples
        bins = np.fft.fftfreq(self.points) * self.points
        self.signed_bins = bins
        frequency = bins * sample_rate_hz / self.points
        magnitude = channel.rrc_response(frequency, sample_rate_hz / 2)
        dispersion = cd_ps_nm * 1e-3
        wavelength = wavelength_nm * 1e-9
        turns = dispersion * wavelength ** 2 * frequency ** 2 / (2 * SPEED_OF_LIGHT)

        # Centre the two-sided response in the kept half with a fixed delay of S/2
        if bulk_delay is None:
            bulk_delay = samples / 2
        self.magnitude = magnitude
        self.phase_term = np.exp(2j * np.pi * (turns - bins * bulk_delay / self.points))
        self.centre = 0
        self.spectrum = None
        self.previous = np.zeros((2, samples), dtype=complex)
        band = 3 * samples // 16
        first = self.points // 4 - band // 2
        self.edge_low = np.arange(first, first + band)
        self.edge_high = self.edge_low + self.points // 2

    def process(self, beat, tau, slip):
        """Return (samples of the block, band-edge bins low and high)."""
        block = np.concatenate((self.previous, beat), axis=1)
        self.previous = beat
        spectrum = np.fft.fft(block, axis=1)
        self.spectrum = spectrum
        static = np.roll(self.magnitude, self.centre) * self.phase_term
        response = static * np.exp(-2j * np.pi * self.signed_bins * tau / self.points)
        compensated = spectrum * response
        time = np.fft.ifft(compensated, axis=1)
        window = self.samples + {0: 0, 1: 1, 2: -1}[slip]
        return (time[:, -window:], compensated[:, self.edge_low], compensated[:, self.edge_high])


class CdScan:
    """chd_ctl's CD scan: coarse points over the range, then fine points about the best coarse
    one, each point waiting for the coefficients, settling and integrating the metric."""

    def __init__(self, samples, coarse=200, fine=20, span=100, limit=2600, settle=32,
                 integrate=64, metric_shift=4):
        self.points = 2 * samples
        self.coarse = coarse
        self.fine = fine
        self.span = span
        self.limit = limit
        self.settle = settle
        self.integrate = integrate
        self.regenerate = 49 + -(-(self.points // 2 + 1) // 32)
        self.timing = TimingRecovery(samples, metric_shift=metric_shift)
        self.timing.enabled = False
        self.dispersion = Dispersion(samples, -limit)
        self.cd = -limit
        self.end = limit
        self.refine = False
        self.best = None
        self.best_sum = None
        self.scanned = []
        self.done = False
        self.beats = 0
        self.start_point()

    def start_point(self):
        self.wait = self.regenerate
        self.settled = 0
        self.count = 0
        self.total = 0.0

    def next_point(self):
        if self.best_sum is None or self.total > self.best_sum:
            self.best, self.best_sum = self.cd, self.total
        self.scanned.append((self.cd, self.total / self.integrate))
        if self.cd >= self.end:
            if self.refine:
                self.done = True
                return
            self.refine = True
            self.cd = max(self.best - self.span, -self.limit)
            self.end = min(self.best + self.span, self.limit)
            self.best = self.best_sum = None
        else:
            self.cd += self.fine if self.refine else self.coarse
        self.start_point()

    def process(self, samples):
        """One beat of front-end output. The new coefficients apply once regenerated."""
        if self.done:
            return
        self.beats += 1
        if self.wait:
            self.wait -= 1
            if not self.wait:
                previous = self.dispersion.previous
                self.dispersion = Dispersion(self.points // 2, self.cd)
                self.dispersion.previous = previous
        _, low, high = self.dispersion.process(samples, 0.0, 0)
        self.timing.detect(low, high)
        if self.wait:
            return
        if self.settled < self.settle:
            self.settled += 1
            return
        self.total += self.timing.log_average
        self.count += 1
        if self.count == self.integrate:
            self.beats += 2
            self.next_point()


class BandCentring:
    """chd_cdc band centring: window powers of the uncompensated spectrum, the one-bin search
    toward the stronger window with a longer integration near the stop, and the handover to
    chd_foe's frequency."""

    # Blocks of a settling decision, max(8, N/32) times the programmed number and at most
    # 2^MOST_BLOCKS_LOG2. The spread of the imbalance grows with the window's width, and the
    # small sizes must resolve a quarter of their wider bin.
    MOST_BLOCKS_LOG2 = 10

    def __init__(self, samples, blocks_log2=5):
        self.points = 2 * samples
        self.log2 = int(math.log2(self.points))
        self.span = self.points // 16
        self.blocks_log2 = blocks_log2
        self.settle_shift = max(3, self.log2 - 5)
        self.path = []
        self.centre = 0
        self.restart()

    def settle_blocks(self):
        return 2 ** min(self.blocks_log2 + self.settle_shift, self.MOST_BLOCKS_LOG2)

    @property
    def blocks(self):
        """Blocks of the next decision."""
        return self.settle_blocks() if self.settling else 2 ** self.blocks_log2

    def restart(self):
        self.centre = 0
        self.first = True
        self.settling = False
        self.done = False
        self.last_sign = 0
        self.last_size = 0
        self.path = [(0, None, None)]
        self.clear_sums()

    def clear_sums(self):
        self.upper = 0
        self.lower = 0
        self.count = 0

    def window_bins(self, centre):
        """Bins of the upper and the lower window, each N/8 wide about +-N/4 from the centre."""
        offsets = np.arange(3 * self.span, 5 * self.span)
        return (centre + offsets) % self.points, (centre - offsets) % self.points

    def powers(self, spectrum, centre):
        """Window powers of one block, spectrum being the unscaled transform of the block."""
        scaled = spectrum * 8 / 2 ** ((self.log2 + 1) // 2)
        parts = np.floor(scaled.real / 16) ** 2 + np.floor(scaled.imag / 16) ** 2
        per_bin = parts.sum(axis=0)
        upper, lower = self.window_bins(centre)
        shift = 2 ** (self.log2 - 3)
        return int(per_bin[upper].sum() // shift), int(per_bin[lower].sum() // shift)

    def block(self, spectrum):
        """Integrate one block and decide after the programmed number."""
        if self.done:
            return
        upper, lower = self.powers(spectrum, self.centre)
        self.upper += upper
        self.lower += lower
        self.count += 1
        if self.count == self.blocks:
            self.decide()

    def decide(self):
        """One decision. The walk steps toward the stronger window while the sign holds. Its
        first sign change or zero starts the settling walk on max(8, N/32) times as many blocks,
        which stops on its own sign change at the bin of the smaller imbalance."""
        imbalance = self.upper - self.lower
        sign = int(np.sign(imbalance))
        size = abs(imbalance)
        stepped = self.centre + sign
        in_range = -self.span <= stepped < self.span
        keep_going = self.first or sign == self.last_sign
        if not self.settling and not keep_going:
            self.settling = True
            self.first = True
            self.last_sign = 0
            self.last_size = 0
            self.path.append((self.centre, self.upper, self.lower))
            self.clear_sums()
            return
        back = self.settling and self.last_size < size
        move = sign != 0 and in_range and (keep_going or back)
        if move:
            self.centre = stepped
        self.path.append((self.centre, self.upper, self.lower))
        if not (move and keep_going):
            self.done = True
        self.first = False
        self.last_sign = sign
        self.last_size = size
        self.clear_sums()

    def follow(self, bins):
        """Take the carrier position in bins from chd_foe, moving only three quarters of a bin
        off the centre, so that the move back lies half a bin away."""
        if abs(bins - self.centre) > 0.75:
            self.centre = int(min(max(math.floor(bins + 0.5), -self.span), self.span - 1))


class TimingRecovery:
    """chd_tr: det M detector, PI loop, slips and gearbox."""

    def __init__(self, samples, kp_shift=6, ki_shift=12, metric_shift=4):
        self.samples = samples

        # The tau of a block's band edge first reaches the block 22 + T beats later, chd_tr's
        # 14 + T cycles and chd_cdc's 8, with T adder-tree levels of three over the edge bins
        bins = 3 * samples // 16
        self.loop_delay = 24 + math.ceil(math.log(bins, 3) - 1e-9)
        self.in_flight = [(0.0, 0)] * (self.loop_delay - 1)
        self.kp = 2.0 ** -(3 + kp_shift)
        self.ki = 2.0 ** -(4 + ki_shift)
        self.average_shift = 2.0 ** -metric_shift
        self.phase = 0.0
        self.rate = 0.0
        self.log_average = None
        self.residue = np.zeros((2, 0), dtype=complex)
        self.slip = 0
        self.slip_pending = False
        self.slips = 0
        self.overflows = 0
        self.enabled = True
        self.window = max(1, 512 // (samples // 2))
        self.rotation_windows = samples // 2
        self.window_sum = 0j
        self.window_edges = 0
        self.window_previous = 0j
        self.rotation = 0j
        self.coherence = 0.0
        self.coherent_updates = 0
        self.locked = False

    def detect(self, low, high):
        matrix = low @ high.conj().T
        determinant = matrix[0, 0] * matrix[1, 1] - matrix[0, 1] * matrix[1, 0]

        # Normalize so that the larger part has 14 integer bits
        larger = max(abs(determinant.real), abs(determinant.imag), 1e-30)
        normalized = determinant * 2.0 ** (14 - math.floor(math.log2(larger)))

        # Turn between window averages, smoothed over P windows (512 band edges)
        self.window_sum += normalized
        self.window_edges += 1
        if self.window_edges == self.window:
            average = self.window_sum / self.window
            turn = average * np.conj(self.window_previous)
            self.rotation += (turn - self.rotation) / self.rotation_windows
            self.window_previous = average
            self.window_sum = 0j
            self.window_edges = 0

        # Average the piecewise linear log2 of the larger part, and divide the error by the
        # power of two of its integer part, which leaves the detector gain to vary by up to three
        exponent = math.floor(math.log2(larger))
        level = exponent + larger / 2 ** exponent - 1
        if self.log_average is None:
            self.log_average = level
        else:
            self.log_average += self.average_shift * (level - self.log_average)
        self.coherent_part = normalized.real
        return determinant.imag / 2 ** math.floor(self.log_average)

    def preload(self):
        """Load the integrator with the turn between windows, limited to a 150 ppm drift."""
        if self.rotation.real <= 0:
            self.rate = 0.0
            return
        angle = math.atan(abs(self.rotation.imag) / self.rotation.real)
        limit = 150e-6 * self.samples
        self.rate = math.copysign(min(angle / (2 * math.pi * self.window), limit),
                                  self.rotation.imag)

    def update(self, low, high, window_slip):
        """One loop update per band edge; returns (tau, slip for the next block)."""
        error = self.detect(low, high)
        if window_slip:
            self.slip_pending = False
        command = 0
        if self.enabled:
            # Lock on the coherent real part of the normalized determinant
            self.coherence += self.coherent_part - self.coherence / 512
            if self.coherence < 1024 * 512:
                self.locked = False
                self.coherent_updates = 0
            elif self.coherence > 2048 * 512:
                self.coherent_updates += 1
                self.locked = self.locked or self.coherent_updates >= 64
            if not self.slip_pending and self.phase > 0.75:
                self.phase -= 1
                command = 1
            elif not self.slip_pending and self.phase < -0.75:
                self.phase += 1
                command = 2
            self.phase += self.rate + self.kp * error
            self.rate += self.ki * error
        else:
            self.coherence = 0.0
            self.coherent_updates = 0
            self.locked = False
        if command:
            self.slip_pending = True
            self.slips += 1

        # Send the phase and its slip through the loop delay together
        self.in_flight.append((self.phase, command))
        return self.in_flight.pop(0)

    def gearbox(self, block):
        """Append a block and return the beats that leave, at most two."""
        self.residue = np.concatenate((self.residue, block), axis=1)
        beats = []
        while self.residue.shape[1] >= self.samples and len(beats) < 2:
            beats.append(self.residue[:, :self.samples])
            self.residue = self.residue[:, self.samples:]
        if self.residue.shape[1] > 2 * self.samples:
            self.residue = self.residue[:, self.samples:]
            self.overflows += 1
        return beats


class Equalizer:
    """chd_mimo: 2x2 butterfly of 15 T/2 taps, CMA or RDE averaged over the beat."""

    TAPS = 15
    RING_POWERS = 256.0 ** 2 * np.array([2.0, 10.0, 18.0])
    RING_THRESHOLDS = 256.0 ** 2 * np.array([6.0, 14.0])

    def __init__(self, symbols, mode="qpsk", mu_shift=8, rde_mu_shift=10, qam_mu_shift=10):
        self.symbols = symbols
        self.mode = mode
        self.mu = 2.0 ** -mu_shift
        self.rde_mu = 2.0 ** -rde_mu_shift
        self.qam_mu = 2.0 ** -qam_mu_shift
        self.rde = np.zeros(2, dtype=bool)
        self.track = False

        # Noise power of the output in output units squared. RDE weights its error by |z|^2, so
        # a ring of nominal power A settles where A + 3N, not A + N, is its target.
        self.ring_offset = 0.0

        # A beat's gradient first reaches the taps that filter the beat this many beats later
        self.loop_delay = 12 + (int(math.log2(symbols)) + 3) // 4
        self.taps = np.zeros((2, 2, self.TAPS), dtype=complex)
        self.reset_taps()
        self.history = np.zeros((2, 13), dtype=complex)
        self.update_enable = False
        self.error_power = np.zeros(2)
        self.reseeds = 0
        self.recentres = 0
        self.shifts = [0, 0]
        self.centre_offsets = [0.0, 0.0]
        self.window = []
        positions = 2 * np.arange(symbols)[:, None] - 13 + np.arange(self.TAPS)[None, :]
        self.index = positions + 13

    def reset_taps(self):
        self.pending = []
        self.taps[:] = 0
        self.taps[0, 0, 7] = 1.0
        self.taps[1, 1, 7] = 1.0

    def rings(self):
        """Ring powers raised by three times the noise power and thresholds raised by once."""
        return self.RING_POWERS + 3 * self.ring_offset, self.RING_THRESHOLDS + self.ring_offset

    def radius(self, power):
        """Target power of every symbol, power being (2, P)."""
        if self.mode == "qpsk":
            return np.full(power.shape, 2 * 512.0 ** 2)
        target = np.full(power.shape, 13.2 * 256.0 ** 2)
        powers, thresholds = self.rings()
        for output in np.flatnonzero(self.rde):
            ring = np.searchsorted(thresholds, power[output], side="right")
            target[output] = powers[ring]
        return target

    def process(self, beat):
        """beat (2, S) complex at the nominal +-128 level; returns (2, P) symbols."""
        extended = np.concatenate((self.history, beat), axis=1)
        self.history = extended[:, -13:]
        windows = extended[:, self.index]
        out = 4 * np.einsum("oik,ink->on", self.taps, windows)

        # Modulus error and beat gradient
        power = np.abs(out) ** 2
        distance = self.radius(power) - power
        step = np.clip(distance / 2 ** 14, -31, 31)
        error = (out / 16) * step
        gradient = np.einsum("on,ink->oik", error, (windows / 2).conj())
        mu = self.step_size()[:, None, None]
        self.pending.append(gradient * 2.0 ** (11 - math.log2(self.symbols)) * mu / 2 ** 26)
        if len(self.pending) >= self.loop_delay:
            delayed = self.pending.pop(0)
            if self.update_enable:
                self.taps += delayed
        self.error_power += (np.mean(np.abs(step), axis=1) * 256 - self.error_power) / 16
        self.check_singularity(out)
        return out

    def step_size(self):
        """Step of each output: RDE, the 16QAM tracking step after the CMA step, or the CMA
        step."""
        if self.mode == "qpsk":
            return np.full(2, self.mu)
        cma = self.qam_mu if self.track else self.mu
        return np.where(self.rde, self.rde_mu, cma)

    def check_singularity(self, out, threshold=0.75, window_beats=16):
        self.window.append(out)
        if len(self.window) < window_beats:
            return
        block = np.concatenate(self.window, axis=1)
        self.window = []
        correlation = abs(np.sum(block[0] * block[1].conj()))
        power = math.sqrt(np.sum(abs(block[0]) ** 2) * np.sum(abs(block[1]) ** 2))

        # Re-seed only on parallel rows as well, because a separated equalizer's outputs are
        # correlated too whenever both polarizations carry the same data symbols
        if power > 0 and correlation / power > threshold and self.rows_parallel(threshold):
            self.reseed()

    def rows_parallel(self, threshold):
        """Squared normalized correlation of the two rows at zero frequency over threshold."""
        response = np.sum(self.taps, axis=2)
        cross = np.vdot(response[1], response[0])
        energy = np.sum(np.abs(response) ** 2, axis=1)
        return abs(cross) ** 2 > threshold * energy[0] * energy[1]

    def reseed(self):
        energy = np.sum(np.abs(self.taps[0]) ** 2, axis=0)
        centre = int(round(np.sum(np.arange(self.TAPS) * energy) / max(energy.sum(), 1e-30)))
        for tap in range(self.TAPS):
            mirror = 2 * centre - tap
            inside = 0 <= mirror < self.TAPS
            self.taps[1, 1, tap] = np.conj(self.taps[0, 0, mirror]) if inside else 0
            self.taps[1, 0, tap] = -np.conj(self.taps[0, 1, mirror]) if inside else 0
        self.reseeds += 1


    def recentre(self):
        """Move each output's taps by whole symbols to their energy centroid, rounded half away
        from zero and held within 3 symbols. The gradients in flight stay as they are."""
        shifts = []
        offsets = []
        for output in range(2):
            energy = np.sum(np.abs(self.taps[output] * 1024.0) ** 2, axis=0)
            total = energy.sum()
            distance = self.TAPS // 2 * total - np.sum(np.arange(self.TAPS) * energy)
            offsets.append(distance / total / 2 if total > 0 else 0.0)
            shift = 0
            for symbols in range(1, 4):
                if total > 0 and distance >= (2 * symbols - 1) * total:
                    shift = symbols
                if total > 0 and distance <= -(2 * symbols - 1) * total:
                    shift = -symbols
            moved = np.zeros_like(self.taps[output])
            for tap in range(self.TAPS):
                source = tap - 2 * shift
                if 0 <= source < self.TAPS:
                    moved[:, tap] = self.taps[output, :, source]
            self.taps[output] = moved
            shifts.append(shift)
        self.shifts = shifts
        self.centre_offsets = offsets
        self.recentres += 1
        return shifts


class FrequencyOffset:
    """chd_foe: coarse fourth-power estimator, fine PI loop and NCO."""

    COARSE_GAIN = 1.64676
    COARSE_FULL_SCALE = 8191
    COARSE_MAX_LOG2 = 15

    def __init__(self, symbols, mode="qpsk", coarse_beats_log2=8, kp_shift=6, ki_shift=12):
        self.symbols = symbols
        self.mode = mode
        self.coarse_beats_log2 = coarse_beats_log2
        self.window_log2 = coarse_beats_log2
        self.kp = 2.0 ** -kp_shift
        self.ki = 2.0 ** -ki_shift
        self.frequency = 0.0
        self.integrator = 0.0
        self.phase = 0.0
        self.last = np.zeros(2, dtype=complex)
        self.accumulator = 0j
        self.window = None
        self.fine_enable = False
        self.coarse_done = False

    def coarse_load(self):
        self.window = 0
        self.window_log2 = self.coarse_beats_log2
        self.accumulator = 0j
        self.coarse_done = False

    def coarse_passes(self):
        """Whether the window just ended is long enough and far enough above noise."""
        slots = 2 * self.symbols * self.window
        shift = 2.0 ** max(0, int(math.log2(2 * self.symbols)) - 4)
        threshold = 16 * 511 * self.COARSE_GAIN * math.sqrt(slots) / (shift * self.window)
        if threshold > self.COARSE_FULL_SCALE:
            return False
        return abs(self.accumulator) >= 16 * math.sqrt(slots)

    def usable(self, symbols):
        if self.mode == "qpsk":
            return np.ones(symbols.shape, dtype=bool)
        magnitude = np.abs(symbols)
        return (magnitude < 586) | (magnitude > 948)

    def process(self, beat):
        """beat (2, P) Cartesian; returns (2, P) derotated."""
        if self.window is not None:
            chained = np.concatenate((self.last[:, None], beat), axis=1)
            keep = self.usable(chained)
            use = keep[:, 1:] & keep[:, :-1]
            differences = np.angle(chained[:, 1:] * chained[:, :-1].conj())
            self.accumulator += np.sum(np.exp(4j * differences) * use)
            self.window += 1
            if self.window == 2 ** self.window_log2:
                if self.coarse_passes():
                    self.frequency = np.angle(self.accumulator) / 4
                    self.integrator = self.frequency
                    self.coarse_done = True
                    self.window = None
                elif self.window_log2 == self.COARSE_MAX_LOG2:
                    self.window = 0
                    self.window_log2 = self.coarse_beats_log2
                    self.accumulator = 0j
                else:
                    self.window_log2 += 1
        self.last = beat[:, -1]
        phases = self.phase + np.arange(self.symbols) * self.frequency
        self.phase = wrap(self.phase + self.symbols * self.frequency, 2 * np.pi)
        return beat * np.exp(-1j * phases)[None, :]

    def fine_update(self, slope):
        """slope is the unwrapped carrier-phase advance over one beat in radians."""
        if not self.fine_enable:
            return
        error = slope / self.symbols
        self.integrator += error * self.ki
        self.frequency = self.integrator + error * self.kp


class CarrierPhase:
    """chd_cpr: Viterbi-Viterbi (QPSK) or blind phase search (16QAM), unwrapped."""

    PAIR_LIMIT = 7 * math.pi / 64

    def __init__(self, symbols, mode="qpsk"):
        self.symbols = symbols
        self.mode = mode
        self.held = None
        self.previous_tail = np.zeros((2, 12), dtype=complex)
        self.held = None
        self.last_estimate = np.zeros(2)
        self.last_difference = np.zeros(2)
        self.last_pair = np.zeros(2)
        self.carry = np.zeros(2)
        self.slope = 0.0
        self.marginal = None

    def phasors(self, beat):
        return np.exp(4j * np.angle(beat))

    RING_RADII = np.array([256 * math.sqrt(2), 256 * math.sqrt(10), 256 * math.sqrt(18)])
    COARSE_PHASES = (np.arange(16) * 64 - 512) * 2 * np.pi / 4096

    def ring_scores(self, symbols, phases):
        """Blind phase search scores r |c| cos(delta), (phases, pols, symbols)."""
        magnitude = np.abs(symbols)
        ring = np.where(magnitude < 586, 0, np.where(magnitude > 948, 2, 1))
        radius = self.RING_RADII[ring]
        angle = (np.angle(symbols)[None] - phases[:, None, None]) % (np.pi / 2)
        middle_point = np.where(angle < np.pi / 4, math.atan(1 / 3), math.atan(3))
        point = np.where(ring == 1, middle_point, np.pi / 4)
        return magnitude * radius * np.cos(angle - point)

    def search(self, window):
        """Two-stage blind phase search on one window (pols, 32)."""
        coarse = self.ring_scores(window, self.COARSE_PHASES).sum(axis=2)
        best = np.argmax(coarse, axis=0)
        estimates = np.empty(2)
        for pol in range(2):
            fine_phases = self.COARSE_PHASES[best[pol]] + (np.arange(8) * 8 - 32) * 2 * np.pi / 4096
            fine = self.ring_scores(window[pol:pol + 1], fine_phases).sum(axis=2)[:, 0]
            estimates[pol] = wrap(fine_phases[np.argmax(fine)], np.pi / 2)
        return estimates

    def process(self, beat):
        """Takes beat k + 1 and returns beat k corrected, or None for the first."""
        if self.held is None:
            self.held = beat
            return None
        current = self.held
        blocks = self.symbols // 8
        estimates = np.empty((2, blocks))
        if self.mode == "qpsk":
            source = self.phasors
        else:
            source = np.asarray
        extended = np.concatenate((self.previous_tail, source(current), source(beat)[:, :20]),
                                  axis=1)

        # The fourth power of a point at an odd multiple of 45 degrees lies at pi
        for block in range(blocks):
            window = extended[:, 8 * block:8 * block + 32]
            if self.mode == "qpsk":
                estimates[:, block] = np.angle(-window.sum(axis=1)) / 4
            else:
                estimates[:, block] = self.search(window)

        # Unwrap across sub-blocks and beats
        steps = wrap(np.diff(np.concatenate((self.last_estimate[:, None], estimates), axis=1),
                             axis=1), np.pi / 2)

        # Flag the pair of steps whose sum is the largest of its neighbours', at the larger step
        preceding = np.concatenate((self.last_difference[:, None], steps[:, :-1]), axis=1)
        pair = np.abs(steps + preceding)
        left = np.concatenate((self.last_pair[:, None], pair[:, :-1]), axis=1)
        right = np.concatenate((pair[:, 1:], np.zeros((2, 1))), axis=1)
        peak = (pair >= self.PAIR_LIMIT) & (pair >= left) & (pair > right)
        earlier = np.concatenate((np.zeros((2, 1), dtype=bool),
                                  np.abs(steps[:, :-1]) > np.abs(steps[:, 1:])), axis=1)
        self.marginal = peak & ~earlier
        self.marginal[:, :-1] |= peak[:, 1:] & earlier[:, 1:]
        self.last_difference = steps[:, -1]
        self.last_pair = pair[:, -1]
        cumulative = np.cumsum(steps, axis=1)
        unwrapped = self.carry[:, None] + cumulative
        self.carry = unwrapped[:, -1]
        self.last_estimate = estimates[:, -1]
        self.slope = float(np.mean(cumulative[:, -1]))

        corrected = current * np.exp(-1j * np.repeat(unwrapped, 8, axis=1))
        self.previous_tail = source(current)[:, -12:]
        self.held = beat
        return corrected


class FrameSync:
    """chd_fsync: training-word search, alignment, pilot offset tracking."""

    def __init__(self, symbols, mode="qpsk", diff_decode=False, threshold=48):
        self.symbols = symbols
        self.mode = mode
        self.diff_decode = diff_decode
        self.threshold = threshold
        self.stream = [[], []]
        self.flags = [[], []]
        self.words = [np.diff(framing.training_quadrants(pol)) % 4 for pol in range(2)]
        self.word_quadrants = [framing.training_quadrants(pol) for pol in range(2)]
        self.pilot_quadrants = []
        for pol in range(2):
            bits = framing.known_bits(framing.SEED_PILOT[pol], framing.PILOTS)
            self.pilot_quadrants.append(framing.QUADRANT_OF_BITS[bits[:, 0], bits[:, 1]])
        self.search_enable = False
        self.lock = None
        self.next_output = None
        self.offsets = None
        self.pending = []
        self.slips = 0
        self.trellis = {}
        self.superframes_done = 0

    @staticmethod
    def quadrants(symbols):
        return np.where(symbols.real >= 0, np.where(symbols.imag >= 0, 0, 3),
                        np.where(symbols.imag >= 0, 1, 2))

    def find_words(self, quadrants):
        """Positions (start of word) where either training word is found."""
        difference = np.diff(quadrants) % 4
        hits = []
        length = len(difference)
        if length < 63:
            return hits
        view = np.lib.stride_tricks.sliding_window_view(difference, 63)
        for word in range(2):
            counts = np.sum(view == self.words[word][None, :], axis=1)
            for position in np.flatnonzero(counts >= self.threshold):
                hits.append((int(position), word))
        return hits

    def acquire(self):
        """Lock when both words repeat one superframe apart on both inputs."""
        length = min(len(self.stream[0]), len(self.stream[1]))
        if length < framing.SUPERFRAME + 64:
            return
        found = {}
        for pol in range(2):
            quadrants = self.quadrants(np.array(self.stream[pol][:length]))
            hits = self.find_words(quadrants)
            positions = {(position, word) for position, word in hits}
            for position, word in hits:
                if (position + framing.SUPERFRAME, word) in positions:
                    found[pol] = (position + framing.SUPERFRAME, word)
        if len(found) < 2:
            return
        (first, word_first), (second, word_second) = found[0], found[1]
        apart = (first - second + framing.SUPERFRAME // 2) % framing.SUPERFRAME \
            - framing.SUPERFRAME // 2
        if word_first != word_second and abs(apart) <= 8:
            if abs(first - second) > 8:
                second = first - apart
                found[1] = (second, word_second)
            by_word = {word: (pol, position) for pol, (position, word) in found.items()}
            self.lock = by_word
            rotations = []
            for word in range(2):
                pol, position = by_word[word]
                received = self.quadrants(np.array(self.stream[pol][position:position + 64]))
                rotation = np.bincount((received - self.word_quadrants[word]) % 4,
                                       minlength=4).argmax()
                rotations.append(int(rotation))
            self.offsets = rotations
            self.next_output = by_word[0][1] + 2 * framing.SUPERFRAME

    SLIP_PENALTY = 1.125
    MARGINAL_PENALTY = 1.0 / 32
    PILOT_REACH = 7
    PILOT_SHIFT = 3

    @staticmethod
    def late_marks(flags):
        """Symbols from the first marginal flag of their pilot interval on."""
        late = np.zeros(len(flags), dtype=bool)
        seen = pending = False
        for index in range(len(flags)):
            if index % 64 == 0:
                pending = bool(np.any(flags[max(0, index - FrameSync.PILOT_REACH):index + 1]))
                seen = False
            else:
                seen = seen or bool(flags[index]) or pending
                pending = False
            late[index] = seen
        return late

    class Trellis:
        """Sliding quadrant trellis of one output, fed one slot at a time."""

        DEPTH = 7

        def __init__(self, offset):
            self.metrics = np.where(np.arange(4) == offset, 0.0, -4.0)
            self.survivors = [[] for _ in range(4)]
            self.decided = offset
            self.flag = False
            self.fed = 0
            self.offsets = []

        def change(self, cost, scale):
            distance = np.array([[min((b - a) % 4, (a - b) % 4) for b in range(4)]
                                 for a in range(4)])
            return np.where(distance == 2, cost + scale * FrameSync.SLIP_PENALTY, cost * distance)

        def feed(self, scores, flagged, scale):
            """Add a slot's scores; flagged tells whether the slot's interval holds a flag."""
            metric = scale * self.metrics[:, None] - self.change(
                scale * (FrameSync.MARGINAL_PENALTY if self.flag else FrameSync.SLIP_PENALTY),
                scale)
            # Keep staying ahead of a change on a tie
            order = np.array([[b, (b + 3) % 4, (b + 1) % 4, (b + 2) % 4] for b in range(4)])
            chosen = [order[b][np.argmax(metric[order[b], b])] for b in range(4)]
            self.metrics = np.array([metric[a, b] + scores[b] for b, a in enumerate(chosen)]) / scale
            self.survivors = [self.survivors[a] + [b] for b, a in enumerate(chosen)]
            self.flag = flagged
            self.fed += 1
            if len(self.survivors[0]) > self.DEPTH:
                preference = [self.decided, (self.decided + 1) % 4, (self.decided + 3) % 4,
                              (self.decided + 2) % 4]
                best = preference[int(np.argmax(self.metrics[preference]))]
                self.decided = self.survivors[best][0]
                self.offsets.append(self.decided)
                self.survivors = [path[1:] for path in self.survivors]

    def scores(self, symbols, quadrants):
        turned = symbols * (1j ** (-quadrants))
        u = turned.real + turned.imag
        v = turned.imag - turned.real
        return np.array([u, v, -u, -v])

    def superframe(self, start):
        """Correct one superframe whose X word starts at stream index start."""
        kinds = framing.symbol_kinds()
        out = np.empty((2, framing.SUPERFRAME), dtype=complex)
        for word in range(2):
            pol, position = self.lock[word]
            base = start + (position - self.lock[0][1])
            symbols = np.array(self.stream[pol][base:base + framing.SUPERFRAME + 9 * 64])
            lead = 64 if base >= 64 else 0
            flags = np.array(self.flags[pol][base - lead:base + framing.SUPERFRAME + 9 * 64], dtype=bool)
            late = self.late_marks(flags)
            raw = flags[lead:]

            # A flag on a pilot or up to PILOT_REACH symbols after it also flags the slot
            # before the pilot, because the sub-block that holds the pilot may carry the slip
            # on either side of it
            early = [bool(raw[64 * slot:64 * slot + self.PILOT_REACH + 1].any())
                     for slot in range(len(raw) // 64 + 1)]
            late = late[lead:]
            slot_flags = late[63::64] | np.array(early[1:len(late[63::64]) + 1], dtype=bool)
            slot_scores = []
            for slot in range(128 + 9):
                index = 64 * slot
                if slot % 128 == 0:
                    known = symbols[index + 56:index + 64]
                    reference = self.word_quadrants[word][56:64]
                    slot_scores.append(self.scores(known, reference).mean(axis=1))
                else:
                    reference = self.pilot_quadrants[word][slot % 128 - 1]
                    score = self.scores(symbols[index:index + 1], reference)[:, 0]
                    # Weaken a pilot that sits by exactly one flag
                    near = raw[index - self.PILOT_REACH:index + self.PILOT_REACH + 1]
                    if int(near.sum()) == 1:
                        score = score / 2 ** self.PILOT_SHIFT
                    slot_scores.append(score)
            slot_scores = np.array(slot_scores)
            scale = float(np.mean(np.max(np.abs(slot_scores), axis=1)))

            # Feed the slots up to the one that decides slot 128, which the marked symbols
            # of slot 127 need, and skip those fed with the superframe before
            if word not in self.trellis:
                self.trellis[word] = self.Trellis(self.offsets[word])
            trellis = self.trellis[word]
            first = trellis.fed - self.superframes_done * 128
            for slot in range(first, 129 + trellis.DEPTH):
                trellis.feed(slot_scores[slot], bool(slot_flags[slot]), scale)
            decided = np.array(trellis.offsets[self.superframes_done * 128:
                                               self.superframes_done * 128 + 129])
            previous = np.concatenate(([self.offsets[word]], decided[:128]))
            turns = (decided[:128] - previous[:128]) % 4
            self.slips += int(np.sum(np.where(turns == 2, 2, turns != 0)))
            offsets = decided
            offset = int(decided[127])
            slot_of = np.arange(framing.SUPERFRAME) // 64
            applied = np.where(late[:framing.SUPERFRAME], offsets[slot_of + 1], offsets[slot_of])
            out[word] = symbols[:framing.SUPERFRAME] * (1j ** (-applied))
            self.offsets[word] = offset

        # Undo differential encoding on data symbols
        if self.diff_decode and self.mode == "qpsk":
            data = kinds == framing.KIND_DATA
            for word in range(2):
                quadrants = self.quadrants(out[word, data])
                previous = np.concatenate(([0], quadrants[:-1]))
                out[word, data] = out[word, data] * (1j ** (-previous))
        return out, kinds == framing.KIND_DATA

    def process(self, beat, marginal=None):
        """Append a beat and the marginal flags of its sub-blocks; returns a list of
        (symbols (2, 8192), data mask) superframes."""
        for pol in range(2):
            self.stream[pol].extend(beat[pol])
            flags = np.zeros(len(beat[pol]), dtype=bool)
            if marginal is not None:
                flags[::8] = marginal[pol]
            self.flags[pol].extend(flags)
        if self.lock is None:
            if not self.search_enable:
                self.stream = [[], []]
                self.flags = [[], []]
            elif len(self.stream[0]) % (framing.SUPERFRAME // 4) < self.symbols:
                self.acquire()
            return []
        ready = []
        needed = self.next_output + framing.SUPERFRAME + 9 * 64 + 16
        while min(len(self.stream[0]), len(self.stream[1])) >= needed:
            ready.append(self.superframe(self.next_output))
            self.superframes_done += 1
            self.next_output += framing.SUPERFRAME
            needed += framing.SUPERFRAME
        return ready


class Demapper:
    """chd_llr: max-log Gray LLR in half nats, noise from the known symbols, and the ring
    offset for chd_mimo with its valid bit."""

    # Clamp of the estimate, 30 and 10 dB 16QAM Es/N0, and the pilot errors a superframe may hold
    NOISE_LOW = 36
    NOISE_HIGH = 3641
    PILOT_ERROR_LIMIT = 31

    def __init__(self, mode="qpsk"):
        self.mode = mode
        self.variance = None
        self.ring_offset = 0
        self.ring_valid = False
        self.clears = []

    def clear_estimate(self, reason):
        """Clear the valid bit, on every entry into acquisition and on a gearbox overflow; the
        offset keeps its value."""
        if self.ring_valid:
            self.clears.append(reason)
        self.ring_valid = False

    @staticmethod
    def pilot_errors(symbols, mask, known_points):
        """Known symbols outside their reference quadrant, a zero component counting as
        positive."""
        known = ~mask
        received = symbols[:, known]
        reference = known_points[:, known]
        wrong = ((received.real >= 0) != (reference.real > 0)) \
            | ((received.imag >= 0) != (reference.imag > 0))
        return int(np.sum(wrong))

    def update_estimate(self, energy, errors):
        """Take a 16QAM superframe's sum of squared pilot errors as the ring offset when it
        passed the pilot-error test. Every superframe of the model is spent wholly in lock."""
        if self.mode != "16qam" or errors > self.PILOT_ERROR_LIMIT:
            return
        noise = min(65535, int(energy // 6876))
        clamped = min(self.NOISE_HIGH, max(self.NOISE_LOW, noise))
        self.ring_offset = (clamped * 1179640 + 2 ** 15) >> 16
        self.ring_valid = True

    def process(self, symbols, mask, known_points):
        """symbols (2, 8192) at the QPSK +-512 scale; returns LLR (8192, 2, 4) ints."""
        level = 512.0 if self.mode == "qpsk" else 768.0
        pilots = ~mask
        error = symbols[:, pilots] - known_points[:, pilots] * level
        variance = np.mean(error.real ** 2 + error.imag ** 2) / 2
        use = self.variance if self.variance is not None else variance
        self.variance = variance
        energy = np.sum(np.clip(np.abs(error.real), 0, 2047) ** 2
                        + np.clip(np.abs(error.imag), 0, 2047) ** 2)
        self.update_estimate(energy, self.pilot_errors(symbols, mask, known_points))
        llr = np.zeros((framing.SUPERFRAME, 2, 4))
        for pol in range(2):
            for component, position in ((symbols[pol].real, 0), (symbols[pol].imag, 1)):
                if self.mode == "qpsk":
                    metric = component
                    llr[:, pol, position] = 4 * 512 * metric / use
                else:
                    unit = 256.0
                    sign = np.where(np.abs(component) <= 2 * unit, component,
                                    2 * component - 2 * unit * np.sign(component))
                    llr[:, pol, position] = 4 * unit * sign / use
                    llr[:, pol, position + 2] = 4 * unit * (np.abs(component) - 2 * unit) / use
        magnitude = np.minimum(31, np.floor(np.abs(llr) + 0.5))
        magnitude = np.maximum(magnitude, 1)
        rounded = np.where(llr < 0, -magnitude, magnitude)
        if self.mode == "qpsk":
            rounded[:, :, 2:] = 0
        rounded[~mask] = 0
        return rounded.astype(np.int16)


class InputSnr:
    """chd_mon's Es/N0 at the ADC: the power of every fourth sample, alternately on the two
    sample phases, against the noise that a high-pass filter finds outside the signal band,
    over 2^14 filter outputs."""

    SPACING = 16
    POWER_SPACING = 4
    OUTPUT_SHIFT = 6
    OUTPUTS_LOG2 = 14
    TOTAL_MAX = 2 ** 32 - 1

    def __init__(self, samples):
        self.samples = samples
        self.taps = np.array(gen_mon_band_pkg.coefficients(), dtype=np.int64)
        energy_log2 = gen_mon_band_pkg.ENERGY_LOG2
        self.noise_shift = energy_log2 - 2 * self.OUTPUT_SHIFT \
            - int(math.log2(self.SPACING // self.POWER_SPACING))
        self.history = np.zeros((4, len(self.taps) - self.SPACING), dtype=np.int64)
        self.beats = 2 ** self.OUTPUTS_LOG2 // (4 * samples // self.SPACING)

        # Alternate the power samples between the two sample phases of a symbol
        steps = np.arange(samples // self.POWER_SPACING)
        self.power_index = self.POWER_SPACING * steps + (steps & 1)
        self.count = 0
        self.noise = 0
        self.power = 0
        self.totals = []
        self.values = []

    def process(self, lanes):
        """lanes (4, S) of ADC codes; returns the new figure in Q8.8 dB at the end of a window."""
        codes = lanes.astype(np.int64)
        extended = np.concatenate((self.history, codes), axis=1)
        self.history = codes[:, codes.shape[1] - self.history.shape[1]:]
        windows = np.stack([extended[:, self.SPACING * index:self.SPACING * index + len(self.taps)]
                            for index in range(self.samples // self.SPACING)], axis=1)
        filtered = (windows @ self.taps) >> self.OUTPUT_SHIFT
        self.noise = min(self.TOTAL_MAX, self.noise + int(np.sum(filtered ** 2)))
        self.power = min(self.TOTAL_MAX, self.power + int(np.sum(codes[:, self.power_index] ** 2)))
        self.count += 1
        if self.count < self.beats:
            return None
        noise = self.noise >> self.noise_shift
        self.totals.append((self.power, noise))
        self.values.append(self.ratio_db(self.power, noise))
        self.count = 0
        self.noise = 0
        self.power = 0
        return self.values[-1]

    @staticmethod
    def log2_q10(value):
        exponent = value.bit_length() - 1
        mantissa = ((value << 6) >> exponent) & 63
        return (exponent << 10) + LOG2_FRACTION[mantissa]

    @classmethod
    def ratio_db(cls, power, noise):
        """10 log10(2 (power - noise) / noise) in Q8.8 as chd_mon_ratio_db forms it."""
        signal = power - noise
        if signal <= 0:
            return 0
        if noise == 0:
            return 0xFFFF
        ratio = cls.log2_q10(signal) - cls.log2_q10(noise) + 1024
        if ratio <= 0:
            return 0
        return ((ratio * 3083 + 2048) >> 12) & 0xFFFF


# Midpoints of each log2 mantissa step, as rtl/gen/gen_mon_log2_pkg.py writes them
LOG2_FRACTION = [round(math.log2(1 + (step + 0.5) / 64) * 1024) for step in range(64)]


def known_points(mode):
    """Known symbols of a superframe on the unit grid, zero on data."""
    points = np.zeros((2, framing.SUPERFRAME), dtype=complex)
    for pol in range(2):
        training = framing.known_bits(framing.SEED_TRAINING[pol], framing.TRAINING)
        pilots = framing.known_bits(framing.SEED_PILOT[pol], framing.PILOTS)
        points[pol, :64] = (1 - 2 * training[:, 0]) + 1j * (1 - 2 * training[:, 1])
        points[pol, 64::64] = (1 - 2 * pilots[:, 0]) + 1j * (1 - 2 * pilots[:, 1])
    return points


class Chain:
    """The units composed, with the sequencer's band centring and the steps from the clock
    step on.

    The dispersion is fixed, so the CD scan is skipped. clock_hold is the
    hold of the clock step before the rate preload, the reset value of
    CLOCK_HOLD by default. With centring the chain starts with the centring
    step, and chd_foe's frequency takes over the centre from the frame step.
    In 16QAM mode with rde_enable the equalizer runs RDE after the CMA step
    while the ring estimate is valid, and with recentre_enable each output's taps move to their
    centroid whenever the CMA step ends in 16QAM mode. A gearbox overflow in the frame or
    track step restarts the frame step with a new frame search.
    """

    def __init__(self, symbols, cd_ps_nm, mode="qpsk", diff_decode=False, fe_gain=256,
                 cma_threshold=4096, settle=32, foe_kp_shift=4, foe_ki_shift=7, bulk_delay=None,
                 clock_hold=1088, wait_timing_lock=True, centring=True, centre_blocks_log2=5,
                 rde_enable=True, recentre_enable=True):
        self.symbols = symbols
        self.front_end = FrontEnd(2 * symbols, gain=(fe_gain,) * 4)
        self.dispersion = Dispersion(2 * symbols, cd_ps_nm, bulk_delay=bulk_delay)
        self.timing = TimingRecovery(2 * symbols)
        self.equalizer = Equalizer(symbols, mode)
        self.frequency = FrequencyOffset(symbols, mode, kp_shift=foe_kp_shift,
                                         ki_shift=foe_ki_shift)
        self.carrier = CarrierPhase(symbols, mode)
        self.frame = FrameSync(symbols, mode, diff_decode)
        self.mode = mode
        self.diff_decode = diff_decode
        self.demapper = Demapper(mode)
        self.known = known_points(mode)
        self.cma_threshold = cma_threshold
        self.settle = settle
        self.clock_hold = clock_hold
        self.wait_timing_lock = wait_timing_lock
        self.centring = BandCentring(2 * symbols, centre_blocks_log2) if centring else None
        self.rde_enable = rde_enable
        self.recentre_enable = recentre_enable
        self.overflows = 0
        self.rde_beats = []
        self.rings = []
        self.timing.enabled = False
        self.step = "centre" if centring else "clock"
        self.step_beats = 0
        self.steps = []
        self.tau = 0.0
        self.slip = 0
        self.slip_blocks = []
        self.beat = 0
        self.superframes = []

    def sequence(self):
        """Steps after the CD scan, each a hold of settle beats, then its exit test."""
        self.step_beats += 1
        held = self.step_beats <= self.hold_beats()
        testable = self.step_beats > self.hold_beats() + self.settle
        following = None
        if self.step == "centre":
            if self.centring.done:
                following = "clock"
        elif self.step == "clock":
            if self.step_beats == self.hold_beats() + 1:
                self.timing.preload()
                self.timing.enabled = True
                self.preload = self.timing.rate
            if testable and (self.timing.locked or not self.wait_timing_lock):
                following = "cma"
        elif self.step == "cma":
            self.equalizer.update_enable = not held
            if held:
                self.equalizer.reset_taps()
            if testable and np.all(self.equalizer.error_power < self.cma_threshold):
                following = "foe"
        elif self.step == "foe":
            if self.step_beats == self.settle + 1:
                self.frequency.coarse_load()
            if self.frequency.coarse_done and not self.frequency.fine_enable:
                self.frequency.fine_enable = True
                self.fine_beats = 0
            if self.frequency.fine_enable:
                self.fine_beats += 1
                if self.fine_beats >= self.settle:
                    following = "frame"
        elif self.step == "frame":
            self.frame.search_enable = not held
            if self.frame.lock is not None:
                following = "track"
        if following:
            self.enter(following)

        # Re-centre the taps as track rises in 16QAM mode
        if following == "foe" and self.mode == "16qam" and self.recentre_enable:
            self.equalizer.recentre()

        # Track after the CMA step, by RDE in 16QAM mode while the ring estimate is valid
        self.equalizer.track = self.step in ("foe", "frame", "track")
        rde = self.rde_enable and self.mode == "16qam" and self.equalizer.track \
            and self.demapper.ring_valid
        self.equalizer.rde[:] = rde
        if rde and not self.rde_beats:
            self.rde_beats.append(self.beat)

    def enter(self, step):
        """Leave the current step; every step but track is acquisition and drops the ring
        estimate."""
        self.steps.append((self.step, self.step_beats))
        self.step = step
        self.step_beats = 0
        if step != "track":
            self.demapper.clear_estimate("acquisition")
            self.rde_beats = []

    def overflow(self):
        """Gearbox overflow: the frame and track steps restart the frame search."""
        self.demapper.clear_estimate("overflow")
        if self.step in ("frame", "track"):
            self.frame = FrameSync(self.symbols, self.mode, self.diff_decode)
            self.enter("frame")

    def hold_beats(self):
        return self.clock_hold if self.step == "clock" else self.settle

    def process(self, lanes):
        self.sequence()
        self.beat += 1
        samples = self.front_end.process(lanes)

        # Log the block that takes each slip, numbered from the first beat as in the design
        if self.slip:
            self.slip_blocks.append((self.beat - 1, 1 if self.slip == 1 else -1))
        block, low, high = self.dispersion.process(samples, self.tau, self.slip)
        if self.centring is not None:
            if self.step == "centre" and self.step_beats > self.settle:
                self.centring.block(self.dispersion.spectrum)
            elif self.step in ("frame", "track"):
                bins = self.frequency.frequency / (2 * np.pi) * self.dispersion.points / 2
                self.centring.follow(bins)
            self.dispersion.centre = self.centring.centre
        self.tau, self.slip = self.timing.update(low, high, self.slip)
        beats = self.timing.gearbox(block)
        if self.timing.overflows != self.overflows:
            self.overflows = self.timing.overflows
            self.overflow()
        for beat in beats:
            symbols = self.equalizer.process(beat)
            derotated = self.frequency.process(symbols)
            corrected = self.carrier.process(derotated)
            if corrected is None:
                continue
            self.frequency.fine_update(self.carrier.slope)
            for superframe, mask in self.frame.process(corrected, self.carrier.marginal):
                llr = self.demapper.process(superframe, mask, self.known)
                self.superframes.append((superframe, mask, llr))

                # Load the rings once per superframe from the latest estimate
                self.equalizer.ring_offset = self.demapper.ring_offset
                self.rings.append((self.demapper.ring_valid, self.demapper.ring_offset))


def run_chain(adc, symbols, cd_ps_nm, mode="qpsk", diff_decode=False, fe_gain=256, progress=None,
              bulk_delay=None, wait_timing_lock=True, cma_threshold=None, centring=True,
              rde_enable=True, recentre_enable=True):
    if cma_threshold is None:
        cma_threshold = 4096 if mode == "qpsk" else 5200
    chain = Chain(symbols, cd_ps_nm, mode, diff_decode, fe_gain, bulk_delay=bulk_delay,
                  wait_timing_lock=wait_timing_lock, cma_threshold=cma_threshold,
                  centring=centring, rde_enable=rde_enable, recentre_enable=recentre_enable)
    samples = 2 * symbols
    beats = adc.shape[1] // samples
    for beat in range(beats):
        chain.process(adc[:, beat * samples:(beat + 1) * samples])
        if progress and beat % 1000 == 999:
            progress("reference: %d of %d beats, %d superframes out" % (beat + 1, beats,
                                                                       len(chain.superframes)))
    return chain


def superframe_errors(chain, tx, meta, skip=1):
    """Bit errors of the reference's superframes against the transmitted ones."""
    superframes = meta["superframes"]
    bits_field = "bits" if meta["diff_encode"] else "sent"
    sent = np.roll(tx[bits_field], meta["start_symbol"], axis=1)
    sent = sent.reshape(2, superframes, framing.SUPERFRAME, 4)
    data = framing.symbol_kinds() == framing.KIND_DATA
    errors = 0
    bits = 0
    width = 2 if meta["mode"] == "qpsk" else 4
    for _, _, llr in chain.superframes[skip:]:
        got = (llr.transpose(1, 0, 2) < 0).astype(np.int8)
        rates = [np.mean(got[:, data, :width] != sent[:, index, data, :width])
                 for index in range(superframes)]
        best = int(np.argmin(rates))
        if rates[best] > 0.25:
            continue
        errors += int(np.sum(got[:, data, :width] != sent[:, best, data, :width]))
        bits += got[:, data, :width].size
    return errors, bits


def chain_ber(out, meta, first_beat=0):
    """Reference bit error rate on the sample file of a top-level run, from its first_beat on."""
    tx, _ = vectors.load_truth(out)
    symbols = meta["symbols_per_beat"]
    adc = vectors.read_adc(out / "adc.hex", 2 * symbols)[:, first_beat * 2 * symbols:]
    settings = vectors.read_settings(out)
    chain = run_chain(adc, symbols, meta["cd_ps_nm"], meta["mode"], bool(meta["diff_encode"]),
                      int(settings.get("fe_gain", 256)), progress=print, wait_timing_lock=True,
                      cma_threshold=int(settings["cma_threshold"]) if "cma_threshold" in settings
                      else None, centring=bool(int(settings.get("cdc_control", 1)) & 1),
                      rde_enable=bool(int(settings.get("rde_enable", 1))),
                      recentre_enable=bool(int(settings.get("recentre_enable", 1))))
    errors, bits = superframe_errors(chain, tx, meta)
    preload = getattr(chain, "preload", None)
    print("reference: rate preload %s sample per beat, steps left after %s beats"
          % ("none" if preload is None else "%.5f" % preload,
             ", ".join("%s %d" % step for step in chain.steps) or "none"))
    if bits == 0:
        raise RuntimeError("the reference chain locked to no superframe (steps left: %s)"
                           % (dict(chain.steps) or "none"))
    print("reference: %d bit errors in %d bits, %d slips corrected, %d timing slips"
          % (errors, bits, chain.frame.slips, chain.timing.slips))
    print("reference: %d re-centres, latest shifts %+d and %+d symbols"
          % (chain.equalizer.recentres, *chain.equalizer.shifts))
    return {"ber": errors / bits, "bits": bits, "errors": errors, "steps": dict(chain.steps),
            "preload": preload, "slip_blocks": chain.slip_blocks,
            "recentres": chain.equalizer.recentres,
            "recentre_shifts": list(chain.equalizer.shifts)}
