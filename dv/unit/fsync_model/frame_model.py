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
LOOK_AHEAD = {16: 39, 32: 23, 64: 15, 128: 12}


def look_ahead(symbols_per_beat):
    return LOOK_AHEAD[symbols_per_beat]


def paired(symbols_per_beat):
    """Two slots per trellis step at P = 128."""
    return symbols_per_beat >= 128


SLIP_PENALTY = 1152
MARGINAL_PENALTY = 32
METRIC_BITS = 16
INITIAL_METRIC = -4096
DEPTH = 7
PILOT_REACH = 7
PILOT_SHIFT = 3


def penalty(flag):
    return MARGINAL_PENALTY if flag else SLIP_PENALTY


def change_cost(a, b, flag):
    """Cost of the change from offset a in a slot to offset b in the next. A flag stands for
    one quarter-turn slip, so the second quarter turn of a half turn costs the full penalty."""
    turn = (b - a) % 4
    if turn == 0:
        return 0
    return penalty(flag) + (SLIP_PENALTY if turn == 2 else 0)


def wrap(value):
    """Path metric arithmetic modulo 2^16, read as signed."""
    return (value + (1 << (METRIC_BITS - 1))) % (1 << METRIC_BITS) - (1 << (METRIC_BITS - 1))


def first_unbeaten(values, order):
    """First entry of order whose wrapped value no other entry beats."""
    for index in order:
        if not any(wrap(values[other] - values[index]) > 0 for other in order if other != index):
            return index
    raise ValueError(f"no path metric wins among {values}")


def branch(u, v, flags, slots, first):
    """Branch metrics B[a][b] and middle offsets x[a][b] of one trellis step over slots."""
    metric = [[0] * 4 for _ in range(4)]
    middle = [[None] * 4 for _ in range(4)]
    entry_flag = False if first else flags[slots[0] - 1]
    for a in range(4):
        for b in range(4):
            if len(slots) == 1:
                metric[a][b] = score(u[slots[0]], v[slots[0]], b) - change_cost(a, b, entry_flag)
                continue
            k = slots[0]
            best = None
            for x in (a, (a + 1) % 4, (a + 3) % 4, (a + 2) % 4):
                total = (score(u[k], v[k], x) + score(u[k + 1], v[k + 1], b)
                         - change_cost(a, x, entry_flag) - change_cost(x, b, flags[k]))
                if best is None or total > best:
                    best = total
                    middle[a][b] = x
            metric[a][b] = best
    return metric, middle


def track(u, v, initial, flags, start=0, stop=None, pair=False):
    """Sliding trellis over slots start to stop - 1, as one tracking run from lock.

    Returns the offset of each decided slot (None for the others) and the slips counted."""
    count = len(u) if stop is None else stop
    step = 2 if pair else 1
    offsets = [None] * len(u)
    metrics = [wrap(0 if state == initial else INITIAL_METRIC) for state in range(4)]
    survivors = [[] for _ in range(4)]
    decided = initial
    next_slot = start
    slips = 0
    for first in range(start, count - step + 1, step):
        slots = list(range(first, first + step))
        branches, middle = branch(u, v, flags, slots, first == start)
        new_metrics = []
        new_survivors = []
        for b in range(4):
            order = [b, (b + 3) % 4, (b + 1) % 4, (b + 2) % 4]
            candidates = {a: wrap(metrics[a] + branches[a][b]) for a in order}
            a = first_unbeaten(candidates, order)
            new_metrics.append(candidates[a])
            path = survivors[a] + ([(first, middle[a][b])] if pair else []) + [(slots[-1], b)]
            new_survivors.append(path)
        metrics = new_metrics
        survivors = new_survivors

        # Decide the slots DEPTH behind from the best state
        best = first_unbeaten(metrics, [decided, (decided + 1) % 4, (decided + 3) % 4,
                                        (decided + 2) % 4])
        while next_slot <= slots[-1] - DEPTH:
            slot, offset = survivors[best][0]
            assert slot == next_slot
            turn = (offset - decided) % 4
            slips += 2 if turn == 2 else (1 if turn else 0)
            offsets[slot] = offset
            decided = offset
            next_slot += 1
            survivors = [path[1:] for path in survivors]
    return offsets, slips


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


def decide(u, v, initial, flags=None, pair=False):
    """Offset per slot by the sliding trellis from slot 0 on, and slips counted. The slots
    left undecided at the end keep the last decided offset."""
    count = len(u)
    if flags is None:
        flags = np.zeros(count, dtype=bool)
    decided, slips = track(u, v, initial, flags, pair=pair)
    offsets = np.zeros(count, dtype=np.int64)
    current = initial
    changes = []
    for slot in range(count):
        if decided[slot] is not None:
            if decided[slot] != current:
                changes.append((slot, decided[slot]))
            current = decided[slot]
        offsets[slot] = current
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
