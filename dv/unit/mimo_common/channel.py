"""Test channel: raised-cosine pulses at two samples per symbol, DGD, SOP and noise."""

import numpy as np

QPSK_LEVEL = 128


def raised_cosine(rolloff=0.1, span=24):
    t = np.arange(-2 * span, 2 * span + 1) / 2.0
    h = np.sinc(t)
    denom = 1.0 - (2.0 * rolloff * t) ** 2
    safe = np.abs(denom) > 1e-9
    h = np.where(safe, h * np.cos(np.pi * rolloff * t) / np.where(safe, denom, 1.0),
                 np.pi / 4 * np.sinc(1.0 / (2 * rolloff)))
    return h


def random_unitary(rng):
    a = rng.normal(size=4)
    a /= np.linalg.norm(a)
    u = np.array([[a[0] + 1j * a[1], a[2] + 1j * a[3]],
                  [-a[2] + 1j * a[3], a[0] - 1j * a[1]]])
    return u * np.exp(1j * rng.uniform(0, 2 * np.pi))


def qpsk(rng, count):
    return (rng.choice([-1.0, 1.0], size=(2, count)) + 1j * rng.choice([-1.0, 1.0], size=(2, count)))


def qam16(rng, count):
    levels = np.array([-3.0, -1.0, 1.0, 3.0])
    return rng.choice(levels, size=(2, count)) + 1j * rng.choice(levels, size=(2, count))


def transmit(symbols, rng, dgd_samples=1, snr_db=20.0, sop=True, level=QPSK_LEVEL):
    """Samples (2, 2*count) of complex floats; sample 2m is the centre of symbol m."""
    count = symbols.shape[1]
    power = np.mean(np.abs(symbols) ** 2)
    up = np.zeros((2, 2 * count), dtype=complex)
    up[:, ::2] = symbols * (level * np.sqrt(2.0 / power))
    h = raised_cosine()
    wave = np.array([np.convolve(up[pol], h, mode="same") for pol in range(2)])
    if sop:
        first = random_unitary(rng)
        second = random_unitary(rng)
    else:
        first = np.eye(2)
        second = np.eye(2)
    wave = first @ wave
    if dgd_samples:
        wave[1] = np.concatenate([np.zeros(dgd_samples), wave[1][:-dgd_samples]])
    wave = second @ wave
    signal_power = np.mean(np.abs(wave[:, ::2]) ** 2)
    noise = np.sqrt(signal_power / 10 ** (snr_db / 10) / 2)
    wave = wave + noise * (rng.normal(size=wave.shape) + 1j * rng.normal(size=wave.shape))
    return wave


def quantize(wave):
    re = np.clip(np.round(wave.real), -512, 511).astype(np.int64)
    im = np.clip(np.round(wave.imag), -512, 511).astype(np.int64)
    return np.stack([re, im], axis=-1)


def evm(z, symbols, skip=40):
    """Best EVM of one output over both sources, delays and a complex gain."""
    zc = z[..., 0] + 1j * z[..., 1]
    best = (np.inf, None, None)
    n = len(zc)
    for pol in range(2):
        for lag in range(-12, 13):
            idx = np.arange(skip, n - 13)
            src = idx + lag
            ok = (src >= 0) & (src < symbols.shape[1])
            s = symbols[pol, src[ok]]
            y = zc[idx[ok]]
            g = np.vdot(s, y) / np.vdot(s, s)
            err = np.sqrt(np.mean(np.abs(y - g * s) ** 2) / np.mean(np.abs(g * s) ** 2))
            if err < best[0]:
                best = (err, pol, lag)
    return best


def rotation(angle, phase=0.0):
    """Unitary that sends a fraction cos(angle)^2 of each polarization's power to its own
    principal state."""
    c = np.cos(angle)
    s = np.sin(angle) * np.exp(1j * phase)
    return np.array([[c, s], [-np.conj(s), c]])


def transmit_dispersed(symbols, rng, first, second, dgd_samples, cd_ps_nm, snr_db,
                       sample_rate_hz=128e9, wavelength_nm=1550.0, level=QPSK_LEVEL):
    """Samples as transmit() gives them, with a fractional DGD between the principal states of
    first and a residual CD, both applied as phases over the whole record."""
    count = symbols.shape[1]
    power = np.mean(np.abs(symbols) ** 2)
    up = np.zeros((2, 2 * count), dtype=complex)
    up[:, ::2] = symbols * (level * np.sqrt(2.0 / power))
    h = raised_cosine()
    wave = np.array([np.convolve(up[pol], h, mode="same") for pol in range(2)])
    wave = first @ wave

    # Delay the second principal state and disperse both
    freq = np.fft.fftfreq(wave.shape[1], 1.0 / sample_rate_hz)
    spectrum = np.fft.fft(wave, axis=1)
    spectrum[1] *= np.exp(-2j * np.pi * freq * dgd_samples / sample_rate_hz)
    wavelength = wavelength_nm * 1e-9
    beta = np.pi * wavelength ** 2 * (cd_ps_nm * 1e-3) / 299792458.0
    spectrum *= np.exp(1j * beta * freq ** 2)[None, :]
    wave = second @ np.fft.ifft(spectrum, axis=1)
    signal_power = np.mean(np.abs(wave[:, ::2]) ** 2)
    noise = np.sqrt(signal_power / 10 ** (snr_db / 10) / 2)
    return wave + noise * (rng.normal(size=wave.shape) + 1j * rng.normal(size=wave.shape))
