"""Framing, channel and frame-synchronizer model for the unit tests."""

import numpy as np

SUPERFRAME = 8192
WORD = 64
SLOT = 64
PILOTS = 127
WINDOW = 8
QPSK_LEVEL = 512
QAM_UNIT = 256
EQ_MIN = -2048
EQ_MAX = 2047


def lfsr_quadrants(seed, count):
    state = seed
    out = np.zeros(count, dtype=np.int64)
    table = {(0, 0): 0, (1, 0): 1, (1, 1): 2, (0, 1): 3}
    for symbol in range(count):
        pair = []
        for _ in range(2):
            bit = ((state >> 14) ^ (state >> 13)) & 1
            state = ((state << 1) | bit) & 0x7FFF
            pair.append(bit)
        out[symbol] = table[tuple(pair)]
    return out


WORD_Q = [lfsr_quadrants(0x4C1F, WORD), lfsr_quadrants(0x1D2B, WORD)]
PILOT_Q = [lfsr_quadrants(0x5A5A, PILOTS), lfsr_quadrants(0x2B2B, PILOTS)]
SIGN_RE = np.array([1, -1, -1, 1])
SIGN_IM = np.array([1, 1, -1, -1])


def quadrant(re, im):
    re = np.asarray(re)
    im = np.asarray(im)
    return 2 * (im < 0) + ((re < 0) ^ (im < 0)).astype(np.int64)


def known_quadrants(pol):
    """Known quadrant per superframe position, -1 for data."""
    known = -np.ones(SUPERFRAME, dtype=np.int64)
    known[:WORD] = WORD_Q[pol]
    known[SLOT::SLOT] = PILOT_Q[pol]
    return known


def data_mask():
    mask = np.ones(SUPERFRAME, dtype=bool)
    mask[:WORD] = False
    mask[SLOT::SLOT] = False
    return mask


def transmit(superframes, mode, rng, diff_from=-1):
    """Transmitted symbols per polarization as integer re, im arrays."""
    mask = data_mask()
    length = superframes * SUPERFRAME
    tx_re = np.zeros((2, length), dtype=np.int64)
    tx_im = np.zeros((2, length), dtype=np.int64)
    data_q = np.zeros((2, length), dtype=np.int64)
    level = QPSK_LEVEL if mode == 0 else 3 * QAM_UNIT
    for pol in range(2):
        known = known_quadrants(pol)
        for frame in range(superframes):
            base = frame * SUPERFRAME
            re = np.zeros(SUPERFRAME, dtype=np.int64)
            im = np.zeros(SUPERFRAME, dtype=np.int64)
            kq = known[~mask]
            re[~mask] = SIGN_RE[kq] * level
            im[~mask] = SIGN_IM[kq] * level
            count = int(mask.sum())
            if mode == 0:
                d = rng.integers(0, 4, count)
                data_q[pol, base:base + SUPERFRAME][mask] = d
                if 0 <= diff_from <= frame:
                    q = np.cumsum(d) % 4
                else:
                    q = d
                re[mask] = SIGN_RE[q] * QPSK_LEVEL
                im[mask] = SIGN_IM[q] * QPSK_LEVEL
            else:
                bits = rng.integers(0, 2, (4, count))
                re[mask] = (1 - 2 * bits[0]) * (3 - 2 * bits[2]) * QAM_UNIT
                im[mask] = (1 - 2 * bits[1]) * (3 - 2 * bits[3]) * QAM_UNIT
                data_q[pol, base:base + SUPERFRAME][mask] = quadrant(re[mask], im[mask])
            tx_re[pol, base:base + SUPERFRAME] = re
            tx_im[pol, base:base + SUPERFRAME] = im
    return tx_re, tx_im, data_q


def rotate(re, im, quarters):
    """Turn counter-clockwise by quarters (array) of 90 degrees."""
    quarters = np.asarray(quarters) % 4
    out_re = np.where(quarters == 0, re, np.where(quarters == 1, -im, np.where(quarters == 2, -re, im)))
    out_im = np.where(quarters == 0, im, np.where(quarters == 1, re, np.where(quarters == 2, -im, -re)))
    return out_re, out_im


def channel(tx_re, tx_im, rotation, rng, sigma=0.0):
    """Apply a per-symbol quadrant rotation and noise, then quantize."""
    re, im = rotate(tx_re, tx_im, rotation)
    re = re.astype(np.float64)
    im = im.astype(np.float64)
    if sigma > 0:
        re = re + rng.normal(0, sigma, re.shape)
        im = im + rng.normal(0, sigma, im.shape)
    re = np.clip(np.round(re), EQ_MIN, EQ_MAX).astype(np.int64)
    im = np.clip(np.round(im), EQ_MIN, EQ_MAX).astype(np.int64)
    return re, im


def negate(value):
    value = np.asarray(value)
    return np.where(value == EQ_MIN, EQ_MAX, -value)


def turn_back(re, im, quarters):
    """Turn clockwise by quarters of 90 degrees with saturating negation."""
    quarters = np.asarray(quarters) % 4
    out_re = np.where(quarters == 0, re, np.where(quarters == 1, im, np.where(quarters == 2, negate(re), negate(im))))
    out_im = np.where(quarters == 0, im, np.where(quarters == 1, negate(re), np.where(quarters == 2, negate(im), re)))
    return out_re, out_im


def soft_value(re, im, known):
    """Offset scores u and v of a known symbol."""
    re = np.asarray(re)
    im = np.asarray(im)
    known = np.asarray(known)
    u = np.select([known == 0, known == 1, known == 2], [re + im, im - re, -re - im], re - im)
    v = np.select([known == 0, known == 1, known == 2], [im - re, -re - im, re - im], re + im)
    return u, v


def slot_values(rx_re, rx_im, pol, marginal=None):
    """Soft values of every slot of a stream that starts at a superframe start."""
    frames = len(rx_re) // SUPERFRAME
    u = np.zeros(frames * 128, dtype=np.int64)
    v = np.zeros(frames * 128, dtype=np.int64)
    for frame in range(frames):
        base = frame * SUPERFRAME
        tail = slice(base + WORD - WINDOW, base + WORD)
        tu, tv = soft_value(rx_re[tail], rx_im[tail], WORD_Q[pol][WORD - WINDOW:])
        u[frame * 128] = int(tu.sum()) >> 3
        v[frame * 128] = int(tv.sum()) >> 3
        pos = base + SLOT * np.arange(1, 128)
        pu, pv = soft_value(rx_re[pos], rx_im[pos], PILOT_Q[pol])
        u[frame * 128 + 1:(frame + 1) * 128] = pu
        v[frame * 128 + 1:(frame + 1) * 128] = pv
    if marginal is not None:
        # Weaken a pilot that sits by exactly one flag
        lone = lone_pilots(marginal, frames * 128)
        u[lone] >>= PILOT_SHIFT
        v[lone] >>= PILOT_SHIFT
    return u, v


def lone_pilots(marginal, slots):
    """Pilot slots with exactly one marginal flag from PILOT_REACH symbols before the pilot to
    PILOT_REACH after it. A single flag there makes the changes on both sides of the pilot
    cheap, so the pilot alone would decide a one-pilot excursion."""
    marginal = np.asarray(marginal, dtype=bool)
    lone = np.zeros(slots, dtype=bool)
    for slot in range(slots):
        if slot % 128 == 0:
            continue
        pilot = slot * SLOT
        lone[slot] = int(marginal[pilot - PILOT_REACH:pilot + PILOT_REACH + 1].sum()) == 1
    return lone


def score(u, v, offset):
    return [u, v, -u, -v][offset % 4]


# Input steps from a beat's entry to its output, per symbols per beat
LOOK_AHEAD = {16: 61, 32: 43, 64: 34, 128: 30}


def look_ahead(symbols_per_beat):
    return LOOK_AHEAD[symbols_per_beat]


SLIP_PENALTY = 1152
MARGINAL_PENALTY = 32
PILOT_REACH = 7
PILOT_SHIFT = 3


def penalty(flag):
    return MARGINAL_PENALTY if flag else SLIP_PENALTY


def half_turn(cost):
    """Cost of a half turn. A flag stands for one quarter-turn slip, so the second quarter
    turn costs the full slip penalty."""
    return cost + SLIP_PENALTY


def select(metric, state, cost):
    """First trellis stage: better neighbour, and staying against a half turn."""
    up = metric[(state + 1) % 4]
    down = metric[(state + 3) % 4]
    here = metric[state]
    across = metric[(state + 2) % 4]
    far = here - across + half_turn(cost) < 0
    return max(up, down), up >= down, across if far else here, far


def next_offset(u, v, flags, slot, current):
    """Offset of a slot given the offset before it, by the backward trellis over its window."""
    metric = [score(u[slot + WINDOW - 1], v[slot + WINDOW - 1], state) for state in range(4)]
    for k in range(WINDOW - 2, -1, -1):
        cost = penalty(flags[slot + k])
        new = []
        for state in range(4):
            high, _, even, far = select(metric, state, cost)
            here = score(u[slot + k], v[slot + k], state)
            kept = even - half_turn(cost) if far else even
            margin = kept - high + cost
            new.append(here + kept if margin >= 0 else here + high - cost)
        metric = new
    cost = penalty(flags[slot - 1] if slot >= 1 else False)
    high, high_up, even, far = select(metric, current, cost)
    kept = even - half_turn(cost) if far else even
    margin = kept - high + cost
    if (margin > 0) if far else (margin >= 0):
        return (current + 2) % 4 if far else current
    return (current + 1) % 4 if high_up else (current + 3) % 4


def marginal_slots(marginal):
    """Slots whose pilot interval holds a marginal flag, and the slots before a pilot that
    has a flag within PILOT_REACH symbols after it, because a sub-block holding the pilot
    may carry a slip on either side of it."""
    marginal = np.asarray(marginal, dtype=bool)
    late = late_marks(marginal)
    flagged = late[SLOT - 1::SLOT].copy()
    for slot in range(len(flagged)):
        pilot = (slot + 1) * SLOT
        flagged[slot] |= bool(marginal[pilot:pilot + PILOT_REACH + 1].any())
    return flagged


def late_marks(marginal):
    """Symbols from the first marginal flag of their pilot interval on. A flag on the
    pilot or up to PILOT_REACH symbols before it counts from the symbol after the pilot."""
    marginal = np.asarray(marginal, dtype=bool)
    late = np.zeros(len(marginal), dtype=bool)
    seen = False
    pending = False
    for index in range(len(marginal)):
        if index % SLOT == 0:
            pending = bool(marginal[max(0, index - PILOT_REACH):index + 1].any())
            seen = False
        else:
            seen = seen or bool(marginal[index]) or pending
            pending = False
        late[index] = seen
    return late


def decide(u, v, initial, flags=None):
    """Offset per slot by the quadrant trellis, and slips counted."""
    count = len(u)
    if flags is None:
        flags = np.zeros(count, dtype=bool)
    offsets = np.zeros(count, dtype=np.int64)
    current = initial
    slips = 0
    changes = []
    for slot in range(count - WINDOW + 1):
        chosen = next_offset(u, v, flags, slot, current)
        if chosen != current:
            change = (chosen - current) % 4
            slips += 2 if change == 2 else 1
            changes.append((slot, chosen))
            current = chosen
        offsets[slot] = current
    offsets[count - WINDOW + 1:] = current
    return offsets, slips, changes


def two_pilot_rule(u, v, initial):
    """The plain rule: a hard offset change seen at one pilot and confirmed at the next."""
    hard = np.argmax(np.stack([u, v, -u, -v]), axis=0)
    current = initial
    slips = 0
    for slot in range(len(hard) - 1):
        if hard[slot] != current and hard[slot + 1] == hard[slot]:
            change = (hard[slot] - current) % 4
            slips += 2 if change == 2 else 1
            current = hard[slot]
    return slips


def symbol_offsets(offsets, late):
    """Offset applied to each symbol: its slot's, or the next slot's from a marginal flag on."""
    slot = np.arange(len(late)) // SLOT
    following = np.minimum(slot + 1, len(offsets) - 1)
    return np.where(late, offsets[following], offsets[slot])


def fsync_output(rx_re, rx_im, pol, offsets, diff_from, mode, late=None):
    """Expected output symbols of one polarization from aligned received symbols."""
    if late is None:
        late = np.zeros(len(rx_re), dtype=bool)
    re, im = turn_back(rx_re, rx_im, symbol_offsets(offsets, late))
    if diff_from >= 0 and mode == 0:
        mask = np.tile(data_mask(), len(rx_re) // SUPERFRAME)
        mask &= np.arange(len(rx_re)) // SUPERFRAME >= diff_from
        q = quadrant(re, im)
        previous = np.zeros(len(re), dtype=np.int64)
        last = 0
        for index in range(len(re)):
            position = index % SUPERFRAME
            if position == 0:
                last = 0
            if mask[index]:
                previous[index] = last
                last = q[index]
        d_re, d_im = turn_back(re, im, previous)
        re = np.where(mask, d_re, re)
        im = np.where(mask, d_im, im)
    return re, im


def to_hex_symbols(re, im):
    """Pack symbols [pol][index] as the testbench reads them, index 0 in the low bits."""
    value = 0
    for pol in reversed(range(re.shape[0])):
        for index in reversed(range(re.shape[1])):
            value = (value << 24) | ((int(re[pol, index]) & 0xFFF) << 12) | (int(im[pol, index]) & 0xFFF)
    return value


def from_hex_symbols(value, symbols):
    re = np.zeros((2, symbols), dtype=np.int64)
    im = np.zeros((2, symbols), dtype=np.int64)
    for pol in range(2):
        for index in range(symbols):
            word = (value >> (24 * (pol * symbols + index))) & 0xFFFFFF
            r = word >> 12
            i = word & 0xFFF
            re[pol, index] = r - 4096 if r >= 2048 else r
            im[pol, index] = i - 4096 if i >= 2048 else i
    return re, im
