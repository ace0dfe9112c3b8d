# Carrier slip truth from the carrier recovery output

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))
import framing  # noqa: E402

SUPERFRAME = framing.SUPERFRAME
SUB_BLOCK = 8
PILOT_SPACING = framing.PILOT_SPACING
# Slot 0 is read from the end of the training word
TRAINING_REFERENCE = framing.TRAINING - 1
ALIGN_SYMBOLS = 4096
LOCK_LEAD_SUPERFRAMES = 2
TRACK_SYMBOLS = 1024
SHIFTS = (-2, -1, 1, 2)
# A count rises once the frame synchronizer has seen eight slots past the change
DECISION_SYMBOLS = 8 * PILOT_SPACING
CORRUPTION_WINDOW = 2048
CORRUPTED_PER_SLIP = 128
POLL_CYCLES = 64


def reference_positions():
    """Superframe positions whose offset decides a slot, in order."""
    return np.array([TRAINING_REFERENCE] + list(range(PILOT_SPACING, SUPERFRAME, PILOT_SPACING)))


def read_carrier_log(path, first_cycle=0, last_cycle=None):
    """Output beats of carrier recovery between two cycles.

    Returns (cycles, symbols) with symbols shaped (beats, 2, P). Each line holds the packed
    symbol_t [2][P] vector, so the last hex digits are symbol 0 of polarization 0, and a
    symbol carries its real part above its imaginary part.
    """
    path = pathlib.Path(path)
    if not path.exists():
        raise FileNotFoundError("no carrier recovery log %s" % path)
    with open(path) as handle:
        header = handle.readline().split()
        if len(header) != 4 or header[0] != "carrier_log":
            raise ValueError("%s does not start with a carrier_log line" % path)
        symbols, pols, bits = (int(word) for word in header[1:])
        if pols != 2 or bits % 8 or bits % 2:
            raise ValueError("%s: %d polarizations of %d bits not understood" % (path, pols, bits))
        width = bits // 2
        size = bits // 8
        cycles = []
        rows = []
        for line in handle:
            words = line.split()
            if len(words) != 2:
                continue
            cycle = int(words[0])
            if cycle < first_cycle or (last_cycle is not None and cycle > last_cycle):
                continue
            if len(words[1]) != 2 * pols * symbols * size:
                raise ValueError("%s: beat at cycle %d has %d hex digits" % (path, cycle,
                                                                              len(words[1])))
            cycles.append(cycle)
            rows.append(bytes.fromhex(words[1]))
    if not rows:
        return np.zeros(0, dtype=np.int64), np.zeros((0, 2, symbols), dtype=complex)
    raw = np.frombuffer(b"".join(rows), dtype=np.uint8).reshape(len(rows), pols * symbols, size)
    raw = raw[:, ::-1, :].astype(np.int64)
    value = np.zeros(raw.shape[:2], dtype=np.int64)
    for byte in range(size):
        value = (value << 8) | raw[:, :, byte]
    mask = (1 << width) - 1
    real = (value >> width) & mask
    imag = value & mask
    real = np.where(real >= 1 << (width - 1), real - (1 << width), real)
    imag = np.where(imag >= 1 << (width - 1), imag - (1 << width), imag)
    return np.array(cycles, dtype=np.int64), (real + 1j * imag).reshape(len(rows), pols, symbols)


def correlate(stream, sent):
    """|sum stream[i] conj(sent[t + i])| for every start t of sent, by FFT."""
    size = 1 << int(np.ceil(np.log2(len(sent) + len(stream))))
    product = np.fft.fft(sent, size) * np.conj(np.fft.fft(stream, size))
    return np.abs(np.fft.ifft(product))[:len(sent) - len(stream) + 1]


def sub_block_sums(stream, sent):
    """Per sub-block sum of stream conj(sent) and the normalization of each."""
    blocks = len(stream) // SUB_BLOCK
    z = stream[:blocks * SUB_BLOCK].reshape(blocks, SUB_BLOCK)
    x = sent[:blocks * SUB_BLOCK].reshape(blocks, SUB_BLOCK)
    sums = np.sum(z * np.conj(x), axis=1)
    norms = np.sqrt(np.sum(np.abs(z) ** 2, axis=1) * np.sum(np.abs(x) ** 2, axis=1))
    return sums, norms


class Truth:
    """Quadrant offset of every sub-block of carrier recovery's output against the stream.

    cycles and symbols come from read_carrier_log, tx and meta from the case's truth. The
    alignment is found at first_cycle (frame lock), where the chain has settled, and the
    offsets start LOCK_LEAD_SUPERFRAMES earlier with that alignment, so that they cover the
    training word whose rotation the frame synchronizer takes at lock.
    """

    def __init__(self, cycles, symbols, tx, meta, first_cycle):
        self.cycles = cycles
        self.per_beat = symbols.shape[2]
        self.start_symbol = meta["start_symbol"]
        self.total = tx["points"].shape[1]
        self.sent = tx["points"]
        self.stream = symbols.transpose(1, 0, 2).reshape(2, -1)
        self.shifts = []
        lead = LOCK_LEAD_SUPERFRAMES * SUPERFRAME // self.per_beat
        settled = int(np.searchsorted(cycles, first_cycle))
        self.settled = settled * self.per_beat
        self.begin = max(0, settled - lead) * self.per_beat
        if self.settled + ALIGN_SYMBOLS > self.stream.shape[1]:
            raise ValueError("fewer than %d output symbols of carrier recovery after cycle %d"
                             % (ALIGN_SYMBOLS, first_cycle))
        self.find_alignment()
        self.track()

    def find_alignment(self):
        """Polarization map and symbol offset from one window after the start."""
        window = slice(self.settled, self.settled + ALIGN_SYMBOLS)
        peaks = {}
        for output in range(2):
            for pol in range(2):
                score = correlate(self.stream[output, window], self.sent[pol])
                start = int(np.argmax(score))
                sorted_scores = np.sort(score)
                peaks[(output, pol)] = (float(score[start]), start,
                                        float(score[start] / max(sorted_scores[-2], 1e-9)))
        straight = peaks[(0, 0)][0] + peaks[(1, 1)][0]
        crossed = peaks[(0, 1)][0] + peaks[(1, 0)][0]
        self.pol_of = (0, 1) if straight >= crossed else (1, 0)
        starts = [peaks[(output, self.pol_of[output])][1] for output in range(2)]
        self.peak_ratio = [peaks[(output, self.pol_of[output])][2] for output in range(2)]
        if min(self.peak_ratio) < 4:
            raise ValueError("no clear alignment of carrier recovery's output with the "
                             "transmitted stream (peak ratios %.1f and %.1f)"
                             % tuple(self.peak_ratio))
        # The outputs can differ by a few symbols, because each equalizer output finds its
        # own centre within the DGD
        self.offset = [start - self.settled for start in starts]

    def track(self):
        """Sub-block offsets from the start on, following shifts of the alignment."""
        length = self.stream.shape[1]
        quadrant = [[], []]
        quality = [[], []]
        position = [[], []]
        for output in range(2):
            offset = self.offset[output]
            sent = self.sent[self.pol_of[output]]
            stream = self.stream[output]

            def score(first, last, shift):
                low = first + offset + shift
                if low < 0 or last + offset + shift > self.total:
                    return -1.0
                sums, _ = sub_block_sums(stream[first:last], sent[low:low + last - first])
                return float(np.sum(np.abs(sums)))

            for first in range(self.begin, length - SUB_BLOCK + 1, TRACK_SYMBOLS):
                last = min(first + TRACK_SYMBOLS, length)
                last -= (last - first) % SUB_BLOCK
                here = score(first, last, 0)
                if here < 0:
                    break
                # Follow shifts only from lock on, where the chain has settled
                scores = {shift: score(first, last, shift) for shift in SHIFTS}
                best = max(scores, key=scores.get)
                if first >= self.settled and scores[best] > 1.5 * here:
                    offset += best
                    self.shifts.append((output, int(self.cycles[first // self.per_beat]), best))
                low = first + offset
                sums, norms = sub_block_sums(stream[first:last], sent[low:low + last - first])
                quadrant[output].append(np.round(np.angle(sums) / (np.pi / 2)).astype(int) % 4)
                quality[output].append(np.abs(sums) / np.maximum(norms, 1e-9))
                position[output].append(np.arange(first, last, SUB_BLOCK) + offset)
        blocks = min(sum(len(part) for part in quadrant[output]) for output in range(2))
        self.quadrant = np.array([np.concatenate(parts)[:blocks] for parts in quadrant])
        self.quality = np.array([np.concatenate(parts)[:blocks] for parts in quality])
        # Transmitted stream index of each sub-block's first symbol, per output
        self.block_start = np.array([np.concatenate(parts)[:blocks] for parts in position])
        self.block_output = np.arange(blocks) * SUB_BLOCK + self.begin

    def block_of(self, output, stream_index):
        """Sub-block of an output holding a transmitted stream index, or -1."""
        starts = self.block_start[output]
        found = np.searchsorted(starts, stream_index, side="right") - 1
        if found < 0 or stream_index >= starts[found] + SUB_BLOCK:
            return -1
        return int(found)

    def cycle_of_block(self, block):
        return int(self.cycles[self.block_output[block] // self.per_beat])

    def unrolled(self, stream_index):
        """(superframe, symbol) of a transmitted stream index."""
        index = (stream_index + self.start_symbol) % self.total
        return index // SUPERFRAME, index % SUPERFRAME

    def references(self, output, first_superframe):
        """Reference points of one output from the superframe before first_superframe on.

        The frame synchronizer loads its offset at lock from the training word before the
        first superframe it tracks, and decides from that superframe's slot 0 on, so the
        first reference is symbol 63 of the superframe before. Returns (stream index,
        sub-block) in order.
        """
        positions = reference_positions()
        end = self.block_start[output][-1] + SUB_BLOCK
        found = []
        base = (first_superframe - 1) * SUPERFRAME - self.start_symbol
        block = self.block_of(output, base + TRAINING_REFERENCE)
        if block < 0:
            raise ValueError("the training word before superframe %d is not in the log"
                             % first_superframe)
        found.append((base + TRAINING_REFERENCE, block))
        superframe = first_superframe
        while True:
            base = superframe * SUPERFRAME - self.start_symbol
            if base >= end:
                break
            for position in positions:
                index = base + position
                if index >= end:
                    break
                block = self.block_of(output, index)
                if block >= 0:
                    found.append((index, block))
            superframe += 1
        return found

    def slips(self, first_superframe):
        """Changes of offset between consecutive reference points, and excursions between them.

        Returns (slips, excursions, references). A slip is (polarization, stream index of the
        reference, stream index of the reference before it, size, signed turn, cycle, tail),
        where tail marks a slip in the last DECISION_SYMBOLS of the log, which the frame
        synchronizer cannot decide before the log ends. An excursion is (polarization, stream
        index of the reference before it, sub-blocks off). references holds both outputs' lists.
        The first pair of references spans the superframe of lock, so it can hold a slip but
        no excursion.
        """
        slips = []
        excursions = []
        references = []
        for output in range(2):
            pol = self.pol_of[output]
            found = self.references(output, first_superframe)
            references.append(found)
            tail = self.block_start[output][-1] + SUB_BLOCK - DECISION_SYMBOLS
            for number, ((before, block_before), (after, block_after)) in enumerate(
                    zip(found, found[1:])):
                old = int(self.quadrant[output, block_before])
                new = int(self.quadrant[output, block_after])
                turn = (new - old) % 4
                if turn:
                    signed = turn if turn < 3 else -1
                    slips.append((pol, after, before, min(turn, 4 - turn), signed,
                                  self.cycle_of_block(block_after), after >= tail))
                    continue
                inside = self.quadrant[output, block_before + 1:block_after]
                off = int(np.sum(inside != old))
                if off and number:
                    excursions.append((pol, before, off))
        slips.sort(key=lambda slip: slip[5])
        return slips, excursions, references


def first_tracked_superframe(matched, record, lock_cycle, symbols_per_beat):
    """Transmitted superframe of the first superframe start at the LLR port after lock."""
    starts = [int(start) for start in np.flatnonzero(record["sf_start"])
              if record["cycle"][start] >= lock_cycle]
    if not starts or not matched:
        raise ValueError("no superframe start at the LLR port after lock")
    beats = SUPERFRAME // symbols_per_beat
    for start, index, _, _ in matched:
        if start >= starts[0] and (start - starts[0]) % beats == 0:
            return int(index) - (start - starts[0]) // beats
    raise ValueError("no received superframe in step with the first start after lock")


def count_increments(notes, final_cycle):
    """(cycle, rise) of every change of FSYNC_SLIP_COUNT that the testbench noted after lock.

    The count read at the end adds what rose after the last poll, placed at final_cycle.
    """
    values = notes.get("fsync_slip_seen", [])
    cycles = notes.get("fsync_slip_cycle", [])
    if "fsync_slip_count_at_lock" not in notes:
        raise ValueError("the testbench noted no FSYNC_SLIP_COUNT at lock")
    previous = notes["fsync_slip_count_at_lock"][-1]
    found = []
    for value, cycle in zip(values, cycles):
        if value > previous:
            found.append((cycle, value - previous))
        elif value < previous:
            raise ValueError("FSYNC_SLIP_COUNT fell from %d to %d at cycle %d" % (previous, value,
                                                                                  cycle))
        previous = value
    final = notes.get("fsync_slip_count", [previous])[-1]
    if final > previous:
        found.append((final_cycle, final - previous))
    return found


def assignment(cost):
    """Column of each row of a square cost matrix at the least total cost (Hungarian method)."""
    size = len(cost)
    row_potential = [0] * (size + 1)
    column_potential = [0] * (size + 1)
    owner = [0] * (size + 1)
    way = [0] * (size + 1)
    for row in range(1, size + 1):
        owner[0] = row
        column = 0
        least = [float("inf")] * (size + 1)
        used = [False] * (size + 1)
        while True:
            used[column] = True
            here = owner[column]
            delta = float("inf")
            step = 0
            for other in range(1, size + 1):
                if used[other]:
                    continue
                reduced = (cost[here - 1][other - 1] - row_potential[here]
                           - column_potential[other])
                if reduced < least[other]:
                    least[other] = reduced
                    way[other] = column
                if least[other] < delta:
                    delta = least[other]
                    step = other
            for other in range(size + 1):
                if used[other]:
                    row_potential[owner[other]] += delta
                    column_potential[other] -= delta
                else:
                    least[other] -= delta
            column = step
            if owner[column] == 0:
                break
        while column:
            previous = way[column]
            owner[column] = owner[previous]
            column = previous
    found = [0] * size
    for column in range(1, size + 1):
        found[owner[column] - 1] = column - 1
    return found


def match(slips, increments, window_cycles):
    """Pair each counted slip with a real one that came at most window_cycles before it.

    Returns (paired, invented, missed): paired holds (slip, count cycle) per real slip that
    the count covers in full. The pairing covers as many counts as it can, and among those
    takes the shortest total delay, because the frame synchronizer decides a slip a fixed
    number of slots after it. A count is therefore not charged to an older slip that it
    did not decide. Slips of the same cycle stay interchangeable.
    """
    units = []
    for number, slip in enumerate(slips):
        units += [number] * slip[3]
    counts = [cycle for cycle, rise in increments for _ in range(rise)]
    invented = []
    covered = [0] * len(slips)
    cycle_counted = [None] * len(slips)

    # Split into groups more than a window apart, to keep each assignment small
    events = sorted([(slips[number][5], 0, unit) for unit, number in enumerate(units)]
                    + [(cycle, 1, row) for row, cycle in enumerate(counts)])
    groups = []
    last = None
    for event in events:
        if last is None or event[0] - last > window_cycles:
            groups.append(([], []))
        groups[-1][event[1]].append(event[2])
        last = event[0]

    for group_units, group_counts in groups:
        # Leave a count unpaired only when no pairing covers it
        unpaired = (window_cycles + 1) * (len(group_counts) + 1)
        size = len(group_counts) + len(group_units)
        cost = [[unpaired] * size for _ in range(size)]
        for row, count in enumerate(group_counts):
            cycle = counts[count]
            for column, unit in enumerate(group_units):
                start = slips[units[unit]][5]
                if start <= cycle <= start + window_cycles:
                    cost[row][column] = cycle - start
        for row in range(len(group_counts), size):
            cost[row] = [0] * size
        picked = assignment(cost)
        for row, count in enumerate(group_counts):
            column = picked[row]
            if column >= len(group_units) or cost[row][column] >= unpaired:
                invented.append(counts[count])
                continue
            number = units[group_units[column]]
            covered[number] += 1
            cycle_counted[number] = counts[count]
    invented.sort()
    paired = [(slip, cycle_counted[number]) for number, slip in enumerate(slips)
              if covered[number] == slip[3]]
    missed = [slip for number, slip in enumerate(slips)
              if covered[number] < slip[3] and not slip[6]]
    return paired, invented, missed


def window_cycles(symbols_per_beat):
    """Cycles from a slip leaving carrier recovery to the count, with the polling added."""
    return (DECISION_SYMBOLS * 2 + 64 * symbols_per_beat) // symbols_per_beat + 400 + POLL_CYCLES


def corrupted_symbols(matched, record, sent, symbols_per_beat, width):
    """Corrupted data symbols of the received superframes, per polarization and unrolled index.

    Returns (corrupted, received), both shaped (2, superframes * SUPERFRAME).
    """
    superframes = sent.shape[1]
    corrupted = np.zeros((2, superframes * SUPERFRAME), dtype=bool)
    received = np.zeros(superframes * SUPERFRAME, dtype=bool)
    data = framing.symbol_kinds() == framing.KIND_DATA
    beats = SUPERFRAME // symbols_per_beat
    for start, index, _, _ in matched:
        llr = record["llr"][start:start + beats].reshape(SUPERFRAME, 2, 4).transpose(1, 0, 2)
        got = (llr[:, :, :width] < 0).astype(np.int8)
        wrong = np.any(got != sent[:, index, :, :width], axis=2) & data[None, :]
        corrupted[:, index * SUPERFRAME:(index + 1) * SUPERFRAME] = wrong
        received[index * SUPERFRAME:(index + 1) * SUPERFRAME] = True
    return corrupted, received


def slip_damage(slips, excursions, corrupted, received, start_symbol):
    """Corrupted data symbols of each slip and excursion, and the rest.

    A slip owns the symbols from the reference before it to CORRUPTION_WINDOW after that, up
    to the next slip or excursion of its polarization. Returns (per slip, per excursion, stray
    per polarization, unreceived slips).
    """
    total = corrupted.shape[1]
    events = [(slip[0], slip[2], "slip", number) for number, slip in enumerate(slips)]
    events += [(pol, before, "excursion", number) for number, (pol, before, _)
               in enumerate(excursions)]
    events.sort(key=lambda event: (event[0], event[1]))
    per_slip = [None] * len(slips)
    per_excursion = [None] * len(excursions)
    owned = np.zeros_like(corrupted)
    unreceived = []
    for number, (pol, before, kind, which) in enumerate(events):
        end = before + CORRUPTION_WINDOW
        if number + 1 < len(events) and events[number + 1][0] == pol:
            end = min(end, events[number + 1][1])
        span = (np.arange(before, end) + start_symbol) % total
        if not np.all(received[span]):
            if kind == "slip":
                unreceived.append(which)
            continue
        count = int(np.sum(corrupted[pol, span]))
        owned[pol, span] = True
        if kind == "slip":
            per_slip[which] = count
        else:
            per_excursion[which] = count
    stray = [int(np.sum(corrupted[pol] & ~owned[pol])) for pol in range(2)]
    return per_slip, per_excursion, stray, unreceived


def describe_slip(slip, start_symbol, total):
    pol, after, before, size, signed, cycle, _ = slip
    index = (after + start_symbol) % total
    return "output %s, superframe %d symbol %d, %+d quarter turn%s, cycle %d" % (
        "XY"[pol], index // SUPERFRAME, index % SUPERFRAME, signed if size == 1 else 2,
        "" if size == 1 else "s", cycle)


def evaluate(folder, notes, matched, record, meta, tx, lock_cycle, symbols_per_beat,
             log_path=None, first_cycle=0, last_cycle=None, say=print):
    """Real, counted and invented slips after lock, excursions and the damage of each slip.

    Returns a dict of figures; figures["problems"] lists what breaks the slip criterion
    (a real slip not counted, a count with no real slip, a slip with more than
    CORRUPTED_PER_SLIP corrupted symbols).
    """
    folder = pathlib.Path(folder)
    cycles, symbols = read_carrier_log(log_path or folder / "carrier.txt", first_cycle,
                                       last_cycle)
    if symbols.shape[2] != symbols_per_beat:
        raise ValueError("carrier log of P = %d in a run of P = %d" % (symbols.shape[2],
                                                                      symbols_per_beat))
    truth = Truth(cycles, symbols, tx, meta, lock_cycle)
    first = first_tracked_superframe(matched, record, lock_cycle, symbols_per_beat)
    slips, excursions, references = truth.slips(first)
    total = truth.total
    window = window_cycles(symbols_per_beat)
    increments = count_increments(notes, int(cycles[-1]))
    paired, invented, missed = match(slips, increments, window)
    width = 2 if meta["mode"] == "qpsk" else 4
    field = "bits" if meta["diff_encode"] else "sent"
    sent = np.roll(tx[field], meta["start_symbol"], axis=1).reshape(2, meta["superframes"],
                                                                    SUPERFRAME, 4)
    corrupted, received = corrupted_symbols(matched, record, sent, symbols_per_beat, width)
    per_slip, per_excursion, stray, unreceived = slip_damage(slips, excursions, corrupted,
                                                             received, truth.start_symbol)
    real = sum(slip[3] for slip in slips)
    counted = sum(rise for _, rise in increments)
    figures = {
        "first_tracked_superframe": first,
        "polarization_of_output": list(truth.pol_of),
        "alignment_peak_ratio": truth.peak_ratio,
        "alignment_shifts": truth.shifts,
        "references": [len(found) for found in references],
        "low_quality_references": int(sum(
            truth.quality[output, block] < 0.5 for output in range(2)
            for _, block in references[output])),
        "real_slips": real,
        "real_slip_events": len(slips),
        "counted_slips": counted,
        "counted_real": counted - len(invented),
        "tail_slips": sum(slip[3] for slip in slips if slip[6]),
        "invented_slips": len(invented),
        "invented_cycles": invented,
        "missed_slips": [describe_slip(slip, truth.start_symbol, total) for slip in missed],
        "between_pilot_excursions": len(excursions),
        "excursion_corrupted": per_excursion,
        "stray_corrupted": stray,
        "window_cycles": window,
        "slips": [],
    }
    delays = []
    counted_at = {id(slip): cycle for slip, cycle in paired}
    for number, slip in enumerate(slips):
        superframe, position = truth.unrolled(slip[1])
        entry = {"where": describe_slip(slip, truth.start_symbol, total),
                 "polarization": slip[0], "superframe": superframe, "symbol": position,
                 "size": slip[3], "turn": slip[4], "cycle": slip[5], "tail": slip[6],
                 "corrupted": per_slip[number], "count_cycle": counted_at.get(id(slip))}
        if entry["count_cycle"] is not None:
            delays.append(entry["count_cycle"] - slip[5])
        figures["slips"].append(entry)
        say("slip truth: %s, %s corrupted symbols, %s" % (
            entry["where"], entry["corrupted"] if entry["corrupted"] is not None else "unreceived",
            "counted after %d cycles" % (entry["count_cycle"] - slip[5])
            if entry["count_cycle"] is not None else
            "too close to the end to be decided" if slip[6] else "not counted"))
    figures["count_delay_cycles"] = [min(delays), max(delays)] if delays else None
    for pol, before, off in excursions:
        superframe, position = truth.unrolled(before)
        say("slip truth: excursion between pilots on output %s after symbol %d of superframe %d, "
            "%d sub-blocks off" % ("XY"[pol], position, superframe, off))
    for cycle in invented:
        say("slip truth: FSYNC_SLIP_COUNT rose at cycle %d with no real slip in the %d cycles "
            "before" % (cycle, window))
    say("slip truth: %s references, %d real slips in %d changes, %d counted, %d of them real, "
        "%d invented, %d missed, %d excursions between pilots, stray corrupted %s"
        % (figures["references"], real, len(slips), counted, figures["counted_real"], len(invented),
           len(missed), len(excursions), stray))
    problems = []
    for slip in missed:
        problems.append("real slip not counted: %s" % describe_slip(slip, truth.start_symbol,
                                                                    total))
    for cycle in invented:
        problems.append("slip counted at cycle %d where none happened" % cycle)
    for number, slip in enumerate(slips):
        if per_slip[number] is not None and per_slip[number] > CORRUPTED_PER_SLIP:
            problems.append("slip at %s corrupts %d symbols, at most %d" % (
                describe_slip(slip, truth.start_symbol, total), per_slip[number],
                CORRUPTED_PER_SLIP))
    for number in unreceived:
        problems.append("the superframes after the slip at %s were not all received" %
                        describe_slip(slips[number], truth.start_symbol, total))
    figures["problems"] = problems
    return figures
