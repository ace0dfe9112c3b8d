# Superframe framing and modulation

import numpy as np

SUPERFRAME = 8192
TRAINING = 64
PILOT_SPACING = 64
PILOTS = SUPERFRAME // PILOT_SPACING - 1

SEED_TRAINING = (0x4C1F, 0x1D2B)
SEED_PILOT = (0x5A5A, 0x2B2B)

KIND_TRAINING = 0
KIND_PILOT = 1
KIND_DATA = 2

# QPSK quadrant of (b0, b1), counter-clockwise from the first quadrant
QUADRANT_OF_BITS = np.array([[0, 3], [1, 2]])
BITS_OF_QUADRANT = np.array([[0, 0], [1, 0], [1, 1], [0, 1]])
QPSK_POINT = np.array([1 + 1j, -1 + 1j, -1 - 1j, 1 - 1j])


class FramingError(Exception):
    pass


def lfsr_bits(seed, count):
    state = seed & 0x7FFF
    out = np.zeros(count, dtype=np.int8)
    for index in range(count):
        bit = ((state >> 14) ^ (state >> 13)) & 1
        state = ((state << 1) | bit) & 0x7FFF
        out[index] = bit
    return out


def known_bits(seed, symbols):
    return lfsr_bits(seed, 2 * symbols).reshape(symbols, 2)


def training_quadrants(pol):
    bits = known_bits(SEED_TRAINING[pol], TRAINING)
    return QUADRANT_OF_BITS[bits[:, 0], bits[:, 1]]


def symbol_kinds():
    kinds = np.full(SUPERFRAME, KIND_DATA, dtype=np.int8)
    kinds[:TRAINING] = KIND_TRAINING
    kinds[PILOT_SPACING::PILOT_SPACING] = KIND_PILOT
    return kinds


def differential_agreement(first, second):
    """Agreeing entries of two differential quadrant sequences, per shift."""
    count = len(first)
    agreement = {}
    for shift in range(-(count - 1), count):
        if shift >= 0:
            agreement[shift] = int(np.sum(first[shift:] == second[:count - shift]))
        else:
            agreement[shift] = int(np.sum(first[:count + shift] == second[-shift:]))
    return agreement


def check_seeds():
    """Recompute the training-word figures and stop if they differ."""
    diff = [np.diff(training_quadrants(pol)) % 4 for pol in range(2)]
    worst = 0
    for first, second, own in ((0, 0, True), (1, 1, True), (0, 1, False)):
        agreement = differential_agreement(diff[first], diff[second])
        if own:
            if agreement.pop(0) != TRAINING - 1:
                raise FramingError("training word %d has no full peak" % first)
        worst = max(worst, max(agreement.values()))
    if worst != 22:
        raise FramingError("off-peak agreement is %d, the framing page gives 22" % worst)
    return worst


def qam16_levels(bits):
    in_phase = (1 - 2 * bits[..., 0]) * (3 - 2 * bits[..., 2])
    quadrature = (1 - 2 * bits[..., 1]) * (3 - 2 * bits[..., 3])
    return in_phase + 1j * quadrature


def superframe(pol, mode, rng, diff_encode=False):
    """One superframe of one polarization.

    Returns (points, bits, sent_bits, kinds). points are on the odd-integer
    grid (QPSK at +-1, 16QAM at +-1 and +-3). bits are the data bits before
    differential encoding, sent_bits the bits of the point actually sent.
    Four bit positions per symbol; QPSK leaves positions 2 and 3 at zero.
    """
    kinds = symbol_kinds()
    bits = np.zeros((SUPERFRAME, 4), dtype=np.int8)

    # Place training word and pilots
    bits[:TRAINING, :2] = known_bits(SEED_TRAINING[pol], TRAINING)
    bits[PILOT_SPACING::PILOT_SPACING, :2] = known_bits(SEED_PILOT[pol], PILOTS)

    # Draw data
    data = kinds == KIND_DATA
    width = 2 if mode == "qpsk" else 4
    bits[data, :width] = rng.integers(0, 2, size=(int(data.sum()), width))
    sent = bits.copy()

    # Encode data quadrants differentially
    if diff_encode:
        if mode != "qpsk":
            raise FramingError("differential encoding is a QPSK option")
        steps = QUADRANT_OF_BITS[bits[data, 0], bits[data, 1]]
        quadrants = np.cumsum(steps) % 4
        sent[data, :2] = BITS_OF_QUADRANT[quadrants]

    if mode == "qpsk":
        points = (1 - 2 * sent[:, 0]) + 1j * (1 - 2 * sent[:, 1])
    else:
        points = qam16_levels(sent)
    return points.astype(np.complex128), bits, sent, kinds


def stream(superframes, mode, seed, diff_encode=False):
    """Consecutive superframes for both polarizations.

    Returns a dict of arrays shaped (2, superframes * SUPERFRAME) for points
    and kinds, and (2, superframes * SUPERFRAME, 4) for bits and sent bits.
    """
    check_seeds()
    rng = np.random.default_rng(seed)
    result = {name: [[], []] for name in ("points", "bits", "sent", "kinds")}
    for _ in range(superframes):
        for pol in range(2):
            points, bits, sent, kinds = superframe(pol, mode, rng, diff_encode)
            result["points"][pol].append(points)
            result["bits"][pol].append(bits)
            result["sent"][pol].append(sent)
            result["kinds"][pol].append(kinds)
    return {name: np.array([np.concatenate(parts[0]), np.concatenate(parts[1])])
            for name, parts in result.items()}


def unit_power_scale(mode):
    return 1 / np.sqrt(2.0) if mode == "qpsk" else 1 / np.sqrt(10.0)


def gray_demap_bits(points, mode):
    """Hard decisions on the odd-integer grid, four positions per symbol."""
    bits = np.zeros(points.shape + (4,), dtype=np.int8)
    bits[..., 0] = points.real < 0
    bits[..., 1] = points.imag < 0
    if mode == "16qam":
        bits[..., 2] = np.abs(points.real) < 2
        bits[..., 3] = np.abs(points.imag) < 2
    return bits


def differential_decode(bits, kinds):
    """Undo differential encoding on the data symbols of one superframe."""
    data = kinds == KIND_DATA
    quadrants = QUADRANT_OF_BITS[bits[data, 0], bits[data, 1]]
    steps = np.diff(np.concatenate(([0], quadrants))) % 4
    decoded = bits.copy()
    decoded[data, :2] = BITS_OF_QUADRANT[steps]
    return decoded
