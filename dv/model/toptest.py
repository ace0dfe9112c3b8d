# Stimulus and checks shared by the top-level chain tests

import argparse
import importlib.util
import json
import math
import pathlib

import numpy as np

import channel
import framing
import vectors


def options(argv, check=False):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    if not check:
        parser.add_argument("--seed", type=int, default=1)
    return parser.parse_args(argv)


def write_settings(out, settings):
    with open(out / "settings.txt", "w") as handle:
        for key, value in settings.items():
            handle.write("%s %d\n" % (key, int(value)))


def generate(argv, link, superframes, settings, switch=None):
    """Build the sample file and the truth for one chain run."""
    args = options(argv)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for pattern in ("*llr.txt", "*adc_log.txt", "*notes.txt", "*capture_*.txt", "adc.hex",
                    "tx.npz", "run.json"):
        for stale in out.glob(pattern):
            stale.unlink()

    print("gen: %d superframes, %s, seed %d" % (superframes, link.to_json().replace("\n", ""),
                                                args.seed), flush=True)
    adc, tx = channel.build(link, superframes, args.seed, switch)
    beats = vectors.write_adc(out / "adc.hex", adc, 2 * args.symbols_per_beat)
    vectors.save_truth(out, tx, link, {"seed": args.seed, "superframes": superframes,
                                       "symbols_per_beat": args.symbols_per_beat, "beats": beats})
    settings = dict(settings)
    settings.update({"cd_ps_nm": round(link.cd_ps_nm), "mode": int(link.mode == "16qam"),
                     "diff_decode": int(link.diff_encode)})
    write_settings(out, settings)
    print("gen: %d ADC beats of %d samples, clipped fraction %.2e, start symbol %d"
          % (beats, 2 * args.symbols_per_beat, tx["clip_fraction"], tx["start_symbol"]), flush=True)
    return out, adc, tx


def read_notes(out, prefix=""):
    """Values the testbench noted, as name: list of integers."""
    notes = {}
    path = out / (prefix + "notes.txt")
    if path.exists():
        for line in path.read_text().splitlines():
            name, value = line.split()
            notes.setdefault(name, []).append(int(value))
    return notes


def note(notes, name, failures):
    """The last value noted under name, or None with a failure."""
    if name not in notes:
        failures.append("the testbench noted no %s" % name)
        return None
    return notes[name][-1]


def read_capture(out, number):
    """Memory image of a capture as bytes, from the lowest address up."""
    lines = (out / ("capture_%d.txt" % number)).read_text().split()
    return b"".join(bytes.fromhex(line)[::-1] for line in lines)


def qpsk_ber(snr_db):
    """Gray QPSK bit error rate at Es/N0 in dB."""
    return 0.5 * math.erfc(math.sqrt(10 ** (snr_db / 10) / 2))


def qam16_ber(snr_db):
    """Gray 16QAM bit error rate at Es/N0 in dB."""
    sigma = math.sqrt(5 / 10 ** (snr_db / 10))

    def tail(x):
        return 0.5 * math.erfc(x / math.sqrt(2))

    return (3 * tail(1 / sigma) + 2 * tail(3 / sigma) - tail(5 / sigma)) / 4


def gray_ber(mode, snr_db):
    return qpsk_ber(snr_db) if mode == "qpsk" else qam16_ber(snr_db)


def snr_of_ber(mode, ber):
    low, high = -10.0, 40.0
    for _ in range(80):
        middle = (low + high) / 2
        if gray_ber(mode, middle) > ber:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def qpsk_snr_of_ber(ber):
    return snr_of_ber("qpsk", ber)


def poisson_upper(mean, tail=1e-3):
    """Smallest count whose upper tail probability is below tail."""
    # Form each term from its logarithm, because exp(-mean) underflows past a mean of about 700
    count, cumulative = 0, 0.0
    while True:
        if mean > 0:
            cumulative += math.exp(count * math.log(mean) - mean - math.lgamma(count + 1))
        else:
            cumulative = 1.0
        if 1 - cumulative < tail:
            return count
        count += 1


def lock_segments(record, gap=64):
    """Segment number of every LLR beat; a gap of more than gap cycles starts a new one."""
    if len(record["cycle"]) == 0:
        return np.zeros(0, dtype=int)
    steps = np.diff(record["cycle"].astype(np.int64))
    return np.concatenate(([0], np.cumsum(steps > gap)))


def received_superframes(record, symbols_per_beat):
    """Start beats of the complete superframes in the LLR record."""
    beats = framing.SUPERFRAME // symbols_per_beat
    segments = lock_segments(record)
    starts = np.flatnonzero(record["sf_start"])
    return [start for start in starts if start + beats <= len(record["sf_start"])
            and segments[start] == segments[start + beats - 1]]


def decoded_bits(record, start, symbols_per_beat, width=2):
    """Hard bits of the first width positions of one received superframe, (2, 8192, width)."""
    beats = framing.SUPERFRAME // symbols_per_beat
    llr = record["llr"][start:start + beats]
    llr = llr.reshape(framing.SUPERFRAME, 2, 4).transpose(1, 0, 2)
    return (llr[:, :, :width] < 0).astype(np.int8)


def transmitted_superframes(tx, meta, field=None):
    """Transmitted bits unrolled into superframes, (2, superframes, 8192, 4)."""
    field = field or ("bits" if meta["diff_encode"] else "sent")
    sent = np.roll(tx[field], meta["start_symbol"], axis=1)
    return sent.reshape(2, meta["superframes"], framing.SUPERFRAME, 4)


def match_superframes(out, symbols, expected=None, may_fail=None):
    """Align the received superframes with the transmitted ones.

    expected maps a name to transmitted bits shaped (2, superframes, 8192, 4),
    one entry per way the receiver may decode them. may_fail(record, start)
    tells whether a superframe may match none, for a stretch of traffic that
    the test corrupts on purpose. Returns (matched, errors,
    bits, failures, record, meta); matched holds (LLR beat of the start,
    transmitted superframe, bit errors, name) per superframe.
    """
    tx, meta = vectors.load_truth(out)
    failures = []
    record = vectors.read_llr(out / "llr.txt", symbols)
    print("check: %d LLR beats recorded" % len(record["cycle"]), flush=True)
    superframes = meta["superframes"]
    width = 2 if meta["mode"] == "qpsk" else 4
    if expected is None:
        expected = {"sent": transmitted_superframes(tx, meta)}
    data = framing.symbol_kinds() == framing.KIND_DATA
    segments = lock_segments(record)

    # Match every complete received superframe
    matched = []
    errors = 0
    bits = 0
    for start in received_superframes(record, symbols):
        got = decoded_bits(record, start, symbols, width)[:, data]
        rates = {(name, index): np.mean(got != sent[:, index, data, :width])
                 for name, sent in expected.items() for index in range(superframes)}
        name, best = min(rates, key=rates.get)
        if rates[(name, best)] > 0.25:
            if may_fail is not None and may_fail(record, start):
                print("check: LLR beat %d matches no transmitted superframe, allowed here" % start)
                continue
            failures.append("superframe at LLR beat %d matches no transmitted superframe "
                            "(best bit error rate %.3f)" % (start, rates[(name, best)]))
            continue
        wrong = int(np.sum(got != expected[name][:, best, data, :width]))
        errors += wrong
        bits += got.size
        matched.append((start, best, wrong, name))
        print("check: LLR beat %d holds superframe %d (%s), %d bit errors"
              % (start, best, name, wrong))

    # Conserve symbols from superframe to superframe within each lock
    # Count the superframes between two matches from their LLR beats, because one that may_fail
    # let match none still holds its place in the stream.
    beats = framing.SUPERFRAME // symbols
    for first, second in zip(matched, matched[1:]):
        if segments[first[0]] != segments[second[0]]:
            continue
        if second[1] != (first[1] + (second[0] - first[0]) // beats) % superframes:
            failures.append("superframe %d follows superframe %d" % (second[1], first[1]))
    if not matched:
        failures.append("no complete superframe received")
    return matched, errors, bits, failures, record, meta


def bound_errors(mode, reference_ber, bits, margin_db=0.3):
    """Errors allowed against the reference: Gray BER at margin_db less SNR, plus a Poisson tail."""
    snr = snr_of_ber(mode, max(reference_ber, 1e-7))
    bound = gray_ber(mode, snr - margin_db)
    return snr, bound, poisson_upper(bound * bits)


def run_model(out, meta, rde_enable=True, beats=None):
    """The model's chain on the sample file of a run, or on its first beats only."""
    import reference

    symbols = meta["symbols_per_beat"]
    adc = vectors.read_adc(out / "adc.hex", 2 * symbols)
    if beats is not None:
        adc = adc[:, :beats * 2 * symbols]
    settings = vectors.read_settings(out)
    chain = reference.run_chain(adc, symbols, meta["cd_ps_nm"], meta["mode"], False,
                                int(settings["fe_gain"]),
                                progress=lambda text: print(text, flush=True),
                                rde_enable=rde_enable)
    print("check: model re-centres %d, latest shifts %+d and %+d symbols"
          % (chain.equalizer.recentres, *chain.equalizer.shifts))
    return chain


def model_errors(out, meta, measured, rde_enable=True):
    """Bit errors, bits and valid ring offsets of the model's superframes whose index measured()
    keeps."""
    tx, _ = vectors.load_truth(out)
    chain = run_model(out, meta, rde_enable)
    sent = transmitted_superframes(tx, meta)
    data = framing.symbol_kinds() == framing.KIND_DATA
    errors = 0
    bits = 0
    offsets = []
    for (_, _, llr), (valid, offset) in zip(chain.superframes[1:], chain.rings[1:]):
        got = (llr.transpose(1, 0, 2) < 0).astype(np.int8)[:, data]
        rates = [np.mean(got != sent[:, index, data]) for index in range(meta["superframes"])]
        best = int(np.argmin(rates))
        if rates[best] <= 0.25 and measured(best):
            errors += int(np.sum(got != sent[:, best, data]))
            bits += got.size
            if valid:
                offsets.append(offset)
    print("check: model re-seeds %d" % chain.equalizer.reseeds)
    if rde_enable and meta["mode"] == "16qam":
        print("check: model RDE from beat %s, ring offsets %s" % (chain.rde_beats or "none", offsets))
    return errors, bits, offsets


# Latency budget (Frame synchronizer, Beat steps and look-ahead)
LATENCY_CYCLES = 200
CPR_LOOK_AHEAD = 1
FSYNC_LOOK_AHEAD = {16: 39, 32: 23, 64: 15, 128: 12}


def latency_samples(out, matched, record, meta):
    """Latency of every ADC beat of the matched superframes, and the cycles that the
    look-ahead beats after it took, as two arrays.

    The latency runs from the ADC beat to the LLR beat holding its last symbol.
    The look-ahead span runs from the ADC beat to the beat CPR_LOOK_AHEAD +
    FSYNC_LOOK_AHEAD later, which is that many cycles when beats arrive in every
    cycle and more at a lower beat rate.
    """
    symbols = meta["symbols_per_beat"]
    ahead = CPR_LOOK_AHEAD + FSYNC_LOOK_AHEAD[symbols]
    beat_index, beat_cycle = vectors.read_beat_log(out / "adc_log.txt")
    cycle_of_beat = dict(zip(beat_index.tolist(), beat_cycle.tolist()))
    latencies, spans = [], []
    total = meta["superframes"] * framing.SUPERFRAME
    beats = framing.SUPERFRAME // symbols
    for start, index, _, _ in matched:
        for offset in range(beats):
            last_symbol = index * framing.SUPERFRAME + (offset + 1) * symbols - 1
            stream_index = (last_symbol - meta["start_symbol"]) % total
            adc_beat = (2 * stream_index + 1) // (2 * symbols)
            if adc_beat in cycle_of_beat and adc_beat + ahead in cycle_of_beat:
                latencies.append(record["cycle"][start + offset] - cycle_of_beat[adc_beat])
                spans.append(cycle_of_beat[adc_beat + ahead] - cycle_of_beat[adc_beat])
    return np.array(latencies, dtype=np.int64), np.array(spans, dtype=np.int64)


def latency_checks(out, matched, record, meta, result):
    """Bound every ADC beat's latency by LATENCY_CYCLES plus the cycles of the look-ahead
    beats that follow it, which is 200 + 1 + 39 = 240 cycles at full rate and P = 16."""
    symbols = meta["symbols_per_beat"]
    ahead = CPR_LOOK_AHEAD + FSYNC_LOOK_AHEAD[symbols]
    latencies, spans = latency_samples(out, matched, record, meta)
    if not len(latencies):
        return ["no ADC beat of a received superframe to measure the latency on"] if matched else []

    # Report the range and the worst beat against its own bound
    excess = latencies - spans
    worst = int(np.argmax(excess))
    result["latency_cycles"] = [int(latencies.min()), float(latencies.mean()),
                                int(latencies.max())]
    result["latency_bound_cycles"] = LATENCY_CYCLES + int(spans[worst])
    result["latency_past_look_ahead_cycles"] = [int(excess.min()), int(excess.max())]
    print("check: latency from ADC beat to LLR beat %d to %d cycles, mean %.1f, over %d beats"
          % (latencies.min(), latencies.max(), latencies.mean(), len(latencies)))
    print("check: latency less its %d look-ahead beats (%d to %d cycles) at most %d cycles, "
          "bound %d" % (ahead, spans.min(), spans.max(), excess.max(), LATENCY_CYCLES))
    over = int(np.sum(excess > LATENCY_CYCLES))
    if over:
        return ["latency over its bound on %d beats, worst %d cycles against %d (%d plus %d "
                "cycles of look-ahead beats)" % (over, latencies[worst],
                                                 LATENCY_CYCLES + spans[worst], LATENCY_CYCLES,
                                                 spans[worst])]
    return []


def recentre_fields(value):
    """shift_x, shift_y and recentre_count of a MIMO_RECENTRE reading."""
    def signed(nibble):
        return nibble - 16 if nibble & 8 else nibble

    return signed(value & 0xF), signed(value >> 4 & 0xF), value >> 8 & 0xFFFF


def recentre_checks(out, model):
    """MIMO_RECENTRE at lock and at the end of the file against the model's re-centres.

    The model re-centres once per CMA step, and a link that locks once has
    passed its only CMA step before lock, so both readings must show the
    model's count and its latest shifts. With recentre_enable low in the
    settings the model must not move the taps either.
    """
    failures = []
    notes = read_notes(out)
    settings = vectors.read_settings(out)
    expected = (*model["recentre_shifts"], model["recentres"])
    if int(settings.get("recentre_enable", 1)) == 0 and expected != (0, 0, 0):
        failures.append("the model re-centred %d times (shifts %+d, %+d) with recentre_enable low"
                        % (expected[2], expected[0], expected[1]))
    result = {"model": list(expected)}
    for when in ("lock", "end"):
        value = note(notes, "mimo_recentre_" + when, failures)
        if value is None:
            continue
        design = recentre_fields(value)
        result[when] = list(design)
        print("check: MIMO_RECENTRE %06x at %s, shifts %+d and %+d, count %d; model %+d and %+d, "
              "count %d" % (value, when, *design, *expected))
        if design != expected:
            failures.append("MIMO_RECENTRE at %s reads shifts %+d and %+d and count %d, the model "
                            "gives %+d, %+d and %d" % (when, *design, *expected))
    return failures, result


def boundary_distance(offset):
    """Symbols from a centroid offset to the nearest rounding boundary of the re-centre."""
    return abs(offset - (math.floor(offset) + 0.5))


def check_recentre_at_lock(argv):
    """MIMO_RECENTRE against the model on the ADC beats that the design took.

    The testbench ends the file a few superframes after lock, so the model
    runs on the beats played and nothing after them.
    """
    args = options(argv, check=True)
    out = pathlib.Path(args.out)
    _, meta = vectors.load_truth(out)
    failures = []
    played = note(read_notes(out), "beats_played", failures)
    result = {}
    if played is not None:
        print("check: model on the first %d of %d ADC beats" % (played, meta["beats"]), flush=True)
        equalizer = run_model(out, meta, beats=played).equalizer
        offsets = equalizer.centre_offsets
        print("check: model centroid offsets %+.3f and %+.3f symbols, %.3f and %.3f from a "
              "rounding boundary" % (*offsets, *map(boundary_distance, offsets)))
        model = {"recentres": equalizer.recentres, "recentre_shifts": list(equalizer.shifts)}
        recentre_failures, result = recentre_checks(out, model)
        result.update({"beats": played, "model_centre_offsets": offsets})
        failures += recentre_failures

    (out / "result.json").write_text(json.dumps(result, indent=1))
    for failure in failures:
        print("check: FAIL %s" % failure)
    if failures:
        raise SystemExit(1)
    print("check: passed")


def load_test_module(test, name):
    """A module such as gen.py from another top-level test's folder."""
    path = pathlib.Path(__file__).resolve().parents[1] / "top" / test / (name + ".py")
    spec = importlib.util.spec_from_file_location("%s_%s" % (test, name), path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def check_chain(argv, reference=None, ber_margin_db=0.3, expected=None, extra=None,
                may_fail=None, recentre=False, counted=None):
    """Align the received superframes with the transmitted ones and bound the BER.

    extra, if given, is called with (out, matched, record, meta) and returns
    further failures. With recentre, the MIMO_RECENTRE readings that the
    testbench noted must match the re-centres of the reference. counted, if
    given, tells from a matched entry whether its superframe counts towards
    the bit error rate, for one that the stimulus damages on purpose.
    """
    args = options(argv, check=True)
    out = pathlib.Path(args.out)
    symbols = args.symbols_per_beat
    matched, errors, bits, failures, record, meta = match_superframes(out, symbols, expected,
                                                                      may_fail)

    # Leave out the superframes that do not count
    if counted is not None:
        width = 2 if meta["mode"] == "qpsk" else 4
        data_bits = 2 * int(np.sum(framing.symbol_kinds() == framing.KIND_DATA)) * width
        for start, index, wrong, _ in matched:
            if not counted((start, index, wrong)):
                print("check: superframe %d at LLR beat %d, %d bit errors, left out of the bit "
                      "error rate" % (index, start, wrong))
                errors -= wrong
                bits -= data_bits

    # Bound the bit error rate by the floating-point reference
    result = {"bits": bits, "errors": errors, "superframes": len(matched)}
    ref = None
    if bits:
        ber = errors / bits
        result["ber"] = ber
        print("check: bit error rate %.3e over %d bits" % (ber, bits))
        if reference is not None:
            ref = reference(out, meta)
            snr, bound, allowed = bound_errors(meta["mode"], ref["ber"], bits, ber_margin_db)
            result.update({"reference_ber": ref["ber"], "reference_snr_db": snr,
                           "ber_bound": bound, "errors_allowed": allowed})
            print("check: reference bit error rate %.3e (%.2f dB effective), bound %.3e at %.1f dB"
                  " less, %d errors allowed" % (ref["ber"], snr, bound, ber_margin_db, allowed))
            if errors > allowed:
                failures.append("%d bit errors, the reference bound allows %d" % (errors, allowed))

    # Compare the re-centre with the reference's
    if recentre:
        if ref is None:
            failures.append("no reference run to compare MIMO_RECENTRE with")
        else:
            recentre_failures, result["recentre"] = recentre_checks(out, ref)
            failures += recentre_failures

    # Bound the latency from the ADC beat to the LLR beat holding its symbols
    failures += latency_checks(out, matched, record, meta, result)

    if extra is not None:
        failures += extra(out, matched, record, meta)

    (out / "result.json").write_text(json.dumps(result, indent=1))
    for failure in failures:
        print("check: FAIL %s" % failure)
    if failures:
        raise SystemExit(1)
    print("check: passed")


def clock_offset_checks(out, matched, record, meta, errors_per_superframe=16, slip_margin=2):
    """Clean superframes and a timing slip count that follows the clock offset."""
    failures = []
    for _, index, wrong, _ in matched:
        if wrong > errors_per_superframe:
            failures.append("superframe %d has %d bit errors, a lost or repeated symbol"
                            % (index, wrong))

    # Slips needed between lock and the end, and over the whole file
    notes = read_notes(out)
    ppm = abs(meta["clock_ppm"])
    samples = 2 * meta["symbols_per_beat"]
    played = note(notes, "beats_played", failures)
    locked = note(notes, "lock_beat", failures)
    slips = note(notes, "tr_slip_count", failures)
    overflows = note(notes, "tr_overflow_count", failures)
    if None in (played, locked, slips, overflows):
        return failures
    low = math.floor(ppm * 1e-6 * samples * (played - locked)) - slip_margin
    high = math.ceil(ppm * 1e-6 * samples * played) + slip_margin
    print("check: TR_SLIP_COUNT %d, %d to %d expected for %.0f ppm" % (slips, low, high, ppm))
    if not low <= slips <= high:
        failures.append("TR_SLIP_COUNT %d outside %d to %d" % (slips, low, high))
    if overflows:
        failures.append("TR_OVERFLOW_COUNT %d" % overflows)
    return failures


def partial_superframe_checks(out, record, matched, meta, errors_per_part=16, error_rate=0.0):
    """Bit errors of the LLR beats outside complete superframes, at the place
    that symbol continuity within each lock gives them.

    The beats ahead of the first complete superframe of a lock and after its
    last one are compared with the transmitted superframes before and after,
    on the symbols that the port marks as data.
    A lost or repeated symbol at a lock's edge shows up here, where the
    complete-superframe match cannot see it. A part may hold errors_per_part
    errors, or error_rate of its bits where that is more.
    """
    failures = []
    symbols = meta["symbols_per_beat"]
    beats = framing.SUPERFRAME // symbols
    width = 2 if meta["mode"] == "qpsk" else 4
    tx, _ = vectors.load_truth(out)
    sent = transmitted_superframes(tx, meta)
    data = framing.symbol_kinds() == framing.KIND_DATA
    segments = lock_segments(record)
    complete = {start + offset for start, _, _, _ in matched for offset in range(beats)}
    for segment in sorted(set(segments.tolist())):
        first = [entry for entry in matched if segments[entry[0]] == segment]
        if not first:
            continue
        start, index = first[0][0], first[0][1]
        parts = {}
        for beat in np.flatnonzero(segments == segment):
            if beat in complete:
                continue
            superframe, offset = divmod(int(beat) - start, beats)
            superframe += index
            if not 0 <= superframe < meta["superframes"]:
                continue
            span = slice(offset * symbols, (offset + 1) * symbols)
            got = (record["llr"][beat, :, :, :width] < 0).astype(np.int8).transpose(1, 0, 2)
            want = sent[:, superframe, span, :width]
            keep = data[span] & (record["mask"][beat] != 0)
            wrong, count = parts.get(superframe, (0, 0))
            parts[superframe] = (wrong + int(np.sum(got[:, keep] != want[:, keep])),
                                 count + int(np.sum(keep)) * 2 * width)
        for superframe, (wrong, count) in sorted(parts.items()):
            print("check: lock %d, part of superframe %d, %d bit errors in %d bits"
                  % (segment, superframe, wrong, count))
            if wrong > max(errors_per_part, error_rate * count):
                failures.append("part of superframe %d in lock %d has %d bit errors in %d bits"
                                % (superframe, segment, wrong, count))
    return failures


def slip_positions(out, meta):
    """Timing slips from the slip log, as (block, direction, superframe symbol).

    Block k comes from ADC beat k after reset, and per *Dispersion
    compensation* its S output samples are the ADC samples kS - S/2 to
    kS + S/2, less tau and the front end's short filter delay. The symbol
    given is the transmitted one at the block's centre, so it is good to a
    few symbols.
    """
    symbols = meta["symbols_per_beat"]
    slips = []
    path = out / "slips.txt"
    if not path.exists():
        return None
    for line in path.read_text().splitlines():
        block, direction, _ = (int(word) for word in line.split())
        centre = block * 2 * symbols * (1 + meta["clock_ppm"] * 1e-6) + meta["timing_offset"]
        symbol = int(round(centre / 2 + meta["start_symbol"])) % framing.SUPERFRAME
        slips.append((block, direction, symbol))
    return slips


def model_slip_checks(design, model, first, last, meta, drift_samples=0.1):
    """Pair the design's timing slips in blocks first to last with the model's.

    design and model hold (block, direction). Two slips pair when they have
    one direction and lie within the blocks in which the clock offset drifts
    by drift_samples, which covers the noise of the loop phase.
    """
    failures = []
    drift = abs(meta["clock_ppm"]) * 1e-6 * 2 * meta["symbols_per_beat"]
    window = math.ceil(drift_samples / drift) if drift else 0

    def partner(block, direction, others):
        return any(abs(block - other) <= window and sign == direction for other, sign in others)

    inside = [(block, direction) for block, direction in design if first <= block < last]
    unpaired = [block for block, direction in inside if not partner(block, direction, model)]
    expected = [(block, direction) for block, direction in model
                if first + window <= block < last - window]
    missing = [block for block, direction in expected if not partner(block, direction, design)]
    print("check: %d design slips and %d model slips in blocks %d to %d, paired within %d blocks"
          % (len(inside), len(expected), first, last, window))
    if unpaired:
        failures.append("design slips in blocks %s have no model slip within %d blocks"
                        % (unpaired, window))
    if missing:
        failures.append("model slips in blocks %s have no design slip within %d blocks"
                        % (missing, window))
    return failures


def superframe_pieces(record, symbols_per_beat):
    """LLR beats of every lock cut at its superframe starts.

    Returns (lock, first beat, beats, symbol of the first beat within its
    superframe) per piece, with None for the symbol in a lock that holds no
    superframe start. Beats ahead of a lock's first start end its superframe.
    """
    beats = framing.SUPERFRAME // symbols_per_beat
    segments = lock_segments(record)
    pieces = []
    for segment in sorted(set(segments.tolist())):
        members = np.flatnonzero(segments == segment)
        starts = members[record["sf_start"][members] != 0]
        cuts = sorted(set([int(members[0])] + starts.tolist() + [int(members[-1]) + 1]))
        for first, end in zip(cuts, cuts[1:]):
            position = None
            if len(starts):
                position = (first - int(starts[0])) % beats * symbols_per_beat
            pieces.append((segment, first, end - first, position))
    return pieces


def tracked_piece_checks(out, record, meta, bound_ber, tail=1e-6):
    """Bit errors of every piece of a superframe that the LLR port delivered.

    Each piece is compared, on the symbols that the port marks as data, with
    the same symbols of every transmitted superframe, and the best match must
    hold no more errors than a Poisson tail of tail above bound_ber on its
    bits. Returns the failures and (lock, first beat, superframe, errors,
    bits) per piece.
    """
    failures = []
    symbols = meta["symbols_per_beat"]
    width = 2 if meta["mode"] == "qpsk" else 4
    tx, _ = vectors.load_truth(out)
    sent = transmitted_superframes(tx, meta)[..., :width]
    judged = []
    for segment, first, beats, position in superframe_pieces(record, symbols):
        if position is None:
            failures.append("lock %d delivers %d LLR beats from beat %d with no superframe start"
                            % (segment, beats, first))
            continue
        keep = record["mask"][first:first + beats].reshape(-1) != 0
        if not keep.any():
            print("check: lock %d, LLR beat %d, %d beats with no data symbol"
                  % (segment, first, beats))
            continue
        if position + beats * symbols > framing.SUPERFRAME:
            failures.append("lock %d runs past a superframe end without a start from LLR beat %d"
                            % (segment, first))
            continue

        # Match the piece with the same symbols of every transmitted superframe
        span = slice(position, position + beats * symbols)
        llr = record["llr"][first:first + beats, :, :, :width]
        got = (llr.reshape(beats * symbols, 2, width).transpose(1, 0, 2) < 0).astype(np.int8)
        candidates = sent[:, :, span].transpose(1, 0, 2, 3)[:, :, keep]
        wrong = np.sum(got[None, :, keep] != candidates, axis=(1, 2, 3))
        best = int(np.argmin(wrong))
        bits = int(np.sum(keep)) * 2 * width
        allowed = poisson_upper(bound_ber * bits, tail)
        print("check: lock %d, LLR beat %d, %d beats from symbol %d, superframe %d, %d bit errors "
              "in %d bits (%.2e), %d allowed" % (segment, first, beats, position, best,
                                                  wrong[best], bits, wrong[best] / max(bits, 1),
                                                  allowed))
        if wrong[best] > allowed:
            failures.append("lock %d delivers %d bit errors in %d bits (%.3f) from LLR beat %d, "
                            "%d allowed" % (segment, wrong[best], bits, wrong[best] / max(bits, 1),
                                            first, allowed))
        judged.append((segment, first, best, int(wrong[best]), bits))
    return failures, judged


# A residual of 1/128 turn per symbol spans a full turn of chd_cpr's 32-symbol window of the
# fourth power, so a track step entered that far from the offset is on a false frequency
# (Control unit, Frequency guard)
TRACK_FREQUENCY_LIMIT = 1 << 17


def check_acquisition(argv, reference, lock_limit_beats, floor_margin_db=3.0,
                      piece_margin_db=2.0, extra=None):
    """A lock that delivers the data by lock_limit_beats and no tracked piece far off.

    Every piece of a superframe that the LLR port delivers, in any lock, is
    bounded by the Gray bit error rate at piece_margin_db below the reference's
    effective SNR (see tracked_piece_checks). The margin lets the first
    superframes of a lock, while the equalizer still settles, pass, and the
    total over the matched superframes keeps the usual bound. The
    track step that holds to the end must start by lock_limit_beats, and its
    lock must deliver a whole superframe. Every entry to the track step must
    find FOE_NCO_FREQ within TRACK_FREQUENCY_LIMIT of the true offset. A
    reference that lies more than floor_margin_db below the Gray curve has
    missed the data itself, so it sets no bound and the check fails. extra, if
    given, is called as in check_chain and returns further failures.
    """
    cache = {}

    def cached(out, meta):
        if "reference" not in cache:
            cache["reference"] = reference(out, meta)
        return cache["reference"]

    def acquisition_checks(out, matched, record, meta):
        failures = []
        notes = read_notes(out)

        # List the track steps and bound the frequency each one took
        entries = notes.get("lock_beat", [])[:1] + notes.get("track_beat", [])
        ends = notes.get("track_end_beat", [])
        frequencies = notes.get("track_nco_freq", [])
        true_frequency = round(meta["freq_offset_hz"] / meta["symbol_rate"] * (1 << 24))
        for number, beat in enumerate(entries):
            frequency = frequencies[number] if number < len(frequencies) else None
            print("check: track step %d from ADC beat %d, FOE_NCO_FREQ %s, true offset %d"
                  % (number, beat, frequency, true_frequency))
            if frequency is None:
                failures.append("the testbench noted no FOE_NCO_FREQ for the track step from "
                                "ADC beat %d" % beat)
                continue
            error = (frequency - true_frequency + (1 << 23)) % (1 << 24) - (1 << 23)
            if abs(error) >= TRACK_FREQUENCY_LIMIT:
                failures.append("the track step from ADC beat %d starts with FOE_NCO_FREQ %d, %d "
                                "from the true offset, a false carrier frequency"
                                % (beat, frequency, error))
        for beat in ends:
            print("check: track step left at ADC beat %d" % beat)

        # Require the last lock by the limit
        if not entries:
            failures.append("no track step")
        elif len(ends) >= len(entries):
            failures.append("the track step was left at ADC beat %d and not entered again"
                            % ends[-1])
        elif entries[-1] > lock_limit_beats:
            failures.append("the lock held to the end starts at ADC beat %d, after %d"
                            % (entries[-1], lock_limit_beats))

        # Bound every tracked piece by a reference that found the data itself
        ref = cached(out, meta)
        floor = gray_ber(meta["mode"], meta["snr_db"] - floor_margin_db)
        if ref["ber"] > floor:
            failures.append("the reference gives bit error rate %.3e, over %.3e at %.1f dB less "
                            "than the link, so it sets no bound" % (ref["ber"], floor,
                                                                   floor_margin_db))
            return failures
        _, bound, _ = bound_errors(meta["mode"], ref["ber"], 1, piece_margin_db)
        print("check: each piece bounded at bit error rate %.3e" % bound)
        piece_failures, judged = tracked_piece_checks(out, record, meta, bound)
        failures += piece_failures
        beats = framing.SUPERFRAME // meta["symbols_per_beat"]
        last = max((piece[0] for piece in judged), default=None)
        whole = [piece for piece in judged if piece[0] == last and
                 record["sf_start"][piece[1]] and piece[1] + beats <= len(record["sf_start"])
                 and lock_segments(record)[piece[1] + beats - 1] == last]
        print("check: %d whole superframes in the last lock" % len(whole))
        if not whole:
            failures.append("the last lock delivers no whole superframe")
        return failures

    def all_checks(out, matched, record, meta):
        failures = acquisition_checks(out, matched, record, meta)
        if extra is not None:
            failures += extra(out, matched, record, meta)
        return failures

    check_chain(argv, reference=cached, extra=all_checks)
