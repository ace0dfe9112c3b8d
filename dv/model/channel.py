# Optical channel and ADC emulator

import dataclasses
import json

import numpy as np

import framing

SPEED_OF_LIGHT = 299792458.0
ROLL_OFF = 0.1
ADC_BITS = 8
NEAR_IDENTITY_RAD = 0.2


@dataclasses.dataclass
class Channel:
    mode: str = "qpsk"
    diff_encode: bool = False
    symbol_rate: float = 64e9
    cd_ps_nm: float = 0.0
    wavelength_nm: float = 1550.0
    dgd_ps: float = 0.0
    pdl_db: float = 0.0
    sop: str = "random"
    sop_rate_rad_s: float = 0.0
    freq_offset_hz: float = 0.0
    linewidth_hz: float = 0.0
    clock_ppm: float = 0.0
    timing_offset: float = 0.0
    snr_db: float = None
    hybrid_phase_deg: tuple = (0.0, 0.0)
    hybrid_gain_db: tuple = (0.0, 0.0)
    iq_skew_ps: tuple = (0.0, 0.0)
    adc_rms: float = 28.0
    start_symbol: int = None
    phase_jumps: tuple = ()
    freq_steps: tuple = ()
    phase_bursts: tuple = ()
    snr_steps: tuple = ()
    signal_loss: tuple = ()
    silence: tuple = ()
    adc_dc_lsb: float = 0.0
    saturation: tuple = ()
    same_symbols: tuple = ()
    same_data: bool = False

    def to_json(self):
        return json.dumps(dataclasses.asdict(self), indent=1)


def rrc_response(frequency, symbol_rate, roll_off=ROLL_OFF):
    """Root-raised-cosine amplitude response, unity in the passband."""
    normalized = np.abs(frequency) / symbol_rate
    low = (1 - roll_off) / 2
    high = (1 + roll_off) / 2
    response = np.zeros_like(normalized)
    response[normalized <= low] = 1.0
    band = (normalized > low) & (normalized < high)
    response[band] = np.sqrt(0.5 * (1 + np.cos(np.pi / roll_off * (normalized[band] - low))))
    return response


def cd_phase(frequency, cd_ps_nm, wavelength_nm):
    """Fibre phase per the framing page, exp(-j pi D lambda^2 f^2 / c)."""
    dispersion = cd_ps_nm * 1e-3
    wavelength = wavelength_nm * 1e-9
    return -np.pi * dispersion * wavelength ** 2 * frequency ** 2 / SPEED_OF_LIGHT


def rotation(angle):
    return np.array([[np.cos(angle), -np.sin(angle)], [np.sin(angle), np.cos(angle)]])


def random_unitary(rng):
    gauss = rng.normal(size=(2, 2)) + 1j * rng.normal(size=(2, 2))
    q, r = np.linalg.qr(gauss)
    return q * (np.diag(r) / np.abs(np.diag(r)))


def near_identity(unitary, limit=NEAR_IDENTITY_RAD):
    """The drawn unitary with its Jones rotation angle scaled from [0, pi/2] into [0, limit].

    The common phase and the rotation axis are kept, so the SOP takes no draw of its own.
    """
    phase = np.sqrt(np.linalg.det(unitary))
    special = unitary / phase
    if special.trace().real < 0:
        phase, special = -phase, -special
    angle = np.arccos(np.clip(special.trace().real / 2, -1.0, 1.0))
    if angle < 1e-12:
        return phase * np.eye(2)
    generator = (np.cos(angle) * np.eye(2) - special) / (1j * np.sin(angle))
    scaled = angle * limit / (np.pi / 2)
    return phase * (np.cos(scaled) * np.eye(2) - 1j * np.sin(scaled) * generator)


def resample(signal, times, taps=48):
    """Band-limited periodic interpolation by a Blackman-windowed sinc."""
    length = signal.shape[-1]
    half = taps // 2
    offsets = np.arange(-half + 1, half + 1)
    window_span = half + 1
    out = np.empty(signal.shape[:-1] + (len(times),), dtype=signal.dtype)
    for start in range(0, len(times), 32768):
        chunk = times[start:start + 32768]
        base = np.floor(chunk).astype(np.int64)
        frac = chunk - base
        distance = offsets[None, :] - frac[:, None]
        window = 0.42 + 0.5 * np.cos(np.pi * distance / window_span) \
            + 0.08 * np.cos(2 * np.pi * distance / window_span)
        kernel = np.sinc(distance) * window
        index = (base[:, None] + offsets[None, :]) % length
        out[..., start:start + len(chunk)] = np.einsum("...nt,nt->...n", signal[..., index], kernel)
    return out


def fractional_delay_real(lane, delay_samples):
    spectrum = np.fft.fft(lane)
    bins = np.fft.fftfreq(len(lane))
    return np.real(np.fft.ifft(spectrum * np.exp(-2j * np.pi * bins * delay_samples)))


def transmit(points, symbol_rate):
    """Two samples per symbol, RRC shaped, unit power per polarization."""
    pols, symbols = points.shape
    upsampled = np.zeros((pols, 2 * symbols), dtype=np.complex128)
    upsampled[:, ::2] = points
    frequency = np.fft.fftfreq(2 * symbols, d=1 / (2 * symbol_rate))
    spectrum = np.fft.fft(upsampled, axis=-1) * rrc_response(frequency, symbol_rate)
    return spectrum, frequency


def emulate(channel, points, seed):
    """Run the channel on unit-grid points (2, symbols).

    Returns (adc, truth), adc being int8 lanes (4, samples) in the order
    XI, XQ, YI, YQ, truth a dict of what the receiver should recover.
    """
    rng = np.random.default_rng(seed + 7919)
    symbol_rate = channel.symbol_rate
    sample_rate = 2 * symbol_rate
    scale = framing.unit_power_scale(channel.mode)
    spectrum, frequency = transmit(points * scale, symbol_rate)

    # Apply dispersion
    spectrum = spectrum * np.exp(1j * cd_phase(frequency, channel.cd_ps_nm, channel.wavelength_nm))

    # Apply first-order PMD about a random axis
    if channel.dgd_ps:
        axis = rotation(rng.uniform(0, np.pi)) @ np.diag([1, np.exp(1j * rng.uniform(0, 2 * np.pi))])
        half_delay = channel.dgd_ps * 1e-12 / 2
        delays = np.array([np.exp(-2j * np.pi * frequency * half_delay),
                           np.exp(2j * np.pi * frequency * half_delay)])
        spectrum = axis.conj().T @ (delays * (axis @ spectrum))
    else:
        rng.uniform(size=2)
    field = np.fft.ifft(spectrum, axis=-1)

    # Apply PDL and static SOP
    pdl_axis = rotation(rng.uniform(0, np.pi))
    loss = np.diag([1.0, 10 ** (-channel.pdl_db / 20)])
    jones = pdl_axis.T @ loss @ pdl_axis
    unitary = random_unitary(rng)
    if channel.sop == "random":
        jones = unitary @ jones
    elif channel.sop == "near_identity":
        jones = near_identity(unitary) @ jones
    elif channel.sop != "identity":
        raise ValueError("sop must be random, near_identity or identity")
    field = jones @ field

    # Sample with the receiver clock
    received = int(field.shape[-1] / (1 + channel.clock_ppm * 1e-6))
    times = np.arange(received) * (1 + channel.clock_ppm * 1e-6) + channel.timing_offset
    if channel.clock_ppm or channel.timing_offset:
        field = resample(field, times)
    else:
        field = field[:, :received]
    seconds = np.arange(received) / sample_rate

    # Rotate the SOP at a rate
    if channel.sop_rate_rad_s:
        angle = channel.sop_rate_rad_s * seconds / 2
        cos, sin = np.cos(angle), np.sin(angle)
        field = np.array([cos * field[0] - sin * field[1], sin * field[0] + cos * field[1]])

    # Add carrier offset and laser phase noise
    steps = rng.normal(scale=np.sqrt(2 * np.pi * channel.linewidth_hz / sample_rate), size=received)
    phase_noise = np.cumsum(steps) if channel.linewidth_hz else np.zeros(received)
    carrier = 2 * np.pi * channel.freq_offset_hz * seconds + phase_noise

    # Change the offset at each (stream symbol, new offset in Hz), keeping the phase continuous
    previous_hz = channel.freq_offset_hz
    for symbol, hertz in channel.freq_steps:
        start = 2 * symbol
        carrier[start:] += 2 * np.pi * (hertz - previous_hz) * (seconds[start:] - seconds[start])
        previous_hz = hertz

    # Add phase jumps, each (stream symbol, radians) and held to the end
    for symbol, radians in channel.phase_jumps:
        carrier[2 * symbol:] += radians

    # Add phase-noise bursts, each (stream symbol, symbols, net radians, RMS step in radians), a
    # random walk tied to its net change at the end and held after it
    for symbol, length, radians, step_rms in channel.phase_bursts:
        samples = 2 * length
        walk = np.cumsum(rng.normal(scale=step_rms, size=samples))
        ramp = np.arange(1, samples + 1) / samples
        bridge = walk - ramp * walk[-1] + ramp * radians
        carrier[2 * symbol:2 * symbol + samples] += bridge
        carrier[2 * symbol + samples:] += radians
    field = field * np.exp(1j * carrier)

    # Add noise at Es/N0 per polarization, then cut the signal in each loss window
    signal_power = np.mean(np.abs(field) ** 2)
    for symbol, length in channel.signal_loss:
        field[:, 2 * symbol:2 * (symbol + length)] = 0
    if channel.snr_db is not None:
        snr = np.full(received, float(channel.snr_db))
        for symbol, snr_db in channel.snr_steps:
            snr[2 * symbol:] = snr_db
        variance = 2 * signal_power / 10 ** (snr / 10)
        noise = rng.normal(size=field.shape) + 1j * rng.normal(size=field.shape)
        field = field + noise * np.sqrt(variance / 2)

    # Apply hybrid imbalance
    lanes = np.empty((4, received))
    for pol in range(2):
        phase = np.deg2rad(channel.hybrid_phase_deg[pol])
        gain = 10 ** (channel.hybrid_gain_db[pol] / 20)
        lanes[2 * pol] = field[pol].real
        lanes[2 * pol + 1] = gain * (field[pol].imag * np.cos(phase) + field[pol].real * np.sin(phase))

    # Skew the quadrature lanes
    for pol in range(2):
        if channel.iq_skew_ps[pol]:
            delay = channel.iq_skew_ps[pol] * 1e-12 * sample_rate
            lanes[2 * pol + 1] = fractional_delay_real(lanes[2 * pol + 1], delay)

    # Quantize with the DC offset, with the gain set before any saturation burst
    gain = channel.adc_rms / np.sqrt(np.mean(lanes ** 2))
    for symbol, length, factor in channel.saturation:
        lanes[:, 2 * symbol:2 * (symbol + length)] *= factor
    limit = 2 ** (ADC_BITS - 1)
    codes = np.clip(np.round(lanes * gain + channel.adc_dc_lsb), -limit, limit - 1).astype(np.int8)

    # Zero every lane in each silence, given as (stream symbol, length)
    for symbol, length in channel.silence:
        codes[:, 2 * symbol:2 * (symbol + length)] = 0

    truth = {
        "carrier_phase": carrier,
        "signal_power": signal_power,
        "adc_gain": gain,
        "jones": jones,
        "clip_fraction": float(np.mean((codes == -limit) | (codes == limit - 1))),
    }
    return codes, truth


def build(channel, superframes, seed, switch=None):
    """Framing and channel for a whole run.

    The symbol stream starts at channel.start_symbol of the first superframe
    (drawn from the seed when None). switch, if given, is (superframe, mode),
    or a list of them in order: from that superframe on the transmitter sends
    that modulation.
    Returns (adc, tx), tx holding the transmitted stream in the order it was
    sent.
    """
    tx = framing.stream(superframes, channel.mode, seed, channel.diff_encode)

    # Switch the modulation at a superframe, keeping unit power
    switches = [] if switch is None else [switch] if isinstance(switch[0], int) else switch
    for number, (first, mode) in enumerate(switches):
        later = framing.stream(superframes, mode, seed + 1 + number)
        later["points"] = later["points"] * (framing.unit_power_scale(mode)
                                             / framing.unit_power_scale(channel.mode))
        cut = first * framing.SUPERFRAME
        for name in ("points", "bits", "sent", "kinds"):
            tx[name][:, cut:] = later[name][:, cut:]
    rng = np.random.default_rng(seed + 104729)
    start = channel.start_symbol
    if start is None:
        start = int(rng.integers(0, framing.SUPERFRAME))
    for name in ("points", "bits", "sent", "kinds"):
        tx[name] = np.roll(tx[name], -start, axis=1)
    tx["start_symbol"] = start

    # Send the X data symbols on Y as well, leaving each polarization its own training word and
    # pilots
    if channel.same_data:
        data = tx["kinds"][0] == framing.KIND_DATA
        for name in ("points", "bits", "sent"):
            tx[name][1, data] = tx[name][0, data]

    # Send the X symbols on Y in each window, given as (stream symbol, length)
    for first, length in channel.same_symbols:
        for name in ("points", "bits", "sent"):
            tx[name][1, first:first + length] = tx[name][0, first:first + length]
    adc, truth = emulate(channel, tx["points"], seed)
    tx.update(truth)
    return adc, tx
