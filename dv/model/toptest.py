# Stimulus and checks shared by the top-level chain tests

import argparse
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


def generate(argv, link, superframes, settings):
    """Build the sample file and the truth for one chain run."""
    args = options(argv)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for stale in ("llr.txt", "adc_log.txt", "adc.hex", "tx.npz", "run.json"):
        (out / stale).unlink(missing_ok=True)

    print("gen: %d superframes, %s, seed %d" % (superframes, link.to_json().replace("\n", ""),
                                                args.seed), flush=True)
    adc, tx = channel.build(link, superframes, args.seed)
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


def qpsk_ber(snr_db):
    """Gray QPSK bit error rate at Es/N0 in dB."""
    return 0.5 * math.erfc(math.sqrt(10 ** (snr_db / 10) / 2))


def qpsk_snr_of_ber(ber):
    low, high = -10.0, 30.0
    for _ in range(80):
        middle = (low + high) / 2
        if qpsk_ber(middle) > ber:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def poisson_upper(mean, tail=1e-3):
    """Smallest count whose upper tail probability is below tail."""
    count, term, cumulative = 0, math.exp(-mean), 0.0
    while True:
        cumulative += term
        if 1 - cumulative < tail:
            return count
        count += 1
        term *= mean / count


def received_superframes(record, symbols_per_beat):
    """Slices of complete superframes in the LLR record, by start beat."""
    beats = framing.SUPERFRAME // symbols_per_beat
    starts = np.flatnonzero(record["sf_start"])
    return [start for start in starts if start + beats <= len(record["sf_start"])]


def decoded_bits(record, start, symbols_per_beat):
    """Hard bits of positions 0 and 1 of one received superframe, (2, 8192, 2)."""
    beats = framing.SUPERFRAME // symbols_per_beat
    llr = record["llr"][start:start + beats]
    llr = llr.reshape(framing.SUPERFRAME, 2, 4).transpose(1, 0, 2)
    return (llr[:, :, :2] < 0).astype(np.int8)


def match_superframes(out, symbols):
    """Align the received superframes with the transmitted ones.

    Returns (matched, errors, bits, failures, record, meta); matched holds
    (LLR beat of the start, transmitted superframe, bit errors) per superframe.
    """
    tx, meta = vectors.load_truth(out)
    failures = []
    record = vectors.read_llr(out / "llr.txt", symbols)
    print("check: %d LLR beats recorded" % len(record["cycle"]), flush=True)
    superframes = meta["superframes"]

    # Unroll the transmitted stream back into superframes
    bits_field = "bits" if meta["diff_encode"] else "sent"
    sent = np.roll(tx[bits_field], meta["start_symbol"], axis=1)
    sent = sent.reshape(2, superframes, framing.SUPERFRAME, 4)
    data = framing.symbol_kinds() == framing.KIND_DATA

    # Match every complete received superframe
    matched = []
    errors = 0
    bits = 0
    for start in received_superframes(record, symbols):
        got = decoded_bits(record, start, symbols)
        rates = [np.mean(got[:, data] != sent[:, index, data, :2]) for index in range(superframes)]
        best = int(np.argmin(rates))
        if rates[best] > 0.25:
            failures.append("superframe at LLR beat %d matches no transmitted superframe "
                            "(best bit error rate %.3f)" % (start, rates[best]))
            continue
        wrong = int(np.sum(got[:, data] != sent[:, best, data, :2]))
        errors += wrong
        bits += got[:, data].size
        matched.append((start, best, wrong))
        print("check: LLR beat %d holds superframe %d, %d bit errors" % (start, best, wrong))

    # Conserve symbols from superframe to superframe
    for (_, index, _), (_, following, _) in zip(matched, matched[1:]):
        if following != (index + 1) % superframes:
            failures.append("superframe %d follows superframe %d" % (following, index))
    if not matched:
        failures.append("no complete superframe received")
    return matched, errors, bits, failures, record, meta


def check_chain(argv, reference=None, ber_margin_db=0.3):
    """Align the received superframes with the transmitted ones and bound the BER."""
    args = options(argv, check=True)
    out = pathlib.Path(args.out)
    symbols = args.symbols_per_beat
    matched, errors, bits, failures, record, meta = match_superframes(out, symbols)
    superframes = meta["superframes"]
    start_symbol = meta["start_symbol"]

    # Bound the bit error rate by the floating-point reference
    result = {"bits": bits, "errors": errors, "superframes": len(matched)}
    if bits:
        ber = errors / bits
        result["ber"] = ber
        print("check: bit error rate %.3e over %d bits" % (ber, bits))
        if reference is not None:
            ref = reference(out, meta)
            snr = qpsk_snr_of_ber(max(ref["ber"], 1e-7))
            bound = qpsk_ber(snr - ber_margin_db)
            allowed = poisson_upper(bound * bits)
            result.update({"reference_ber": ref["ber"], "reference_snr_db": snr,
                           "ber_bound": bound, "errors_allowed": allowed})
            print("check: reference bit error rate %.3e (%.2f dB effective), bound %.3e at %.1f dB"
                  " less, %d errors allowed" % (ref["ber"], snr, bound, ber_margin_db, allowed))
            if errors > allowed:
                failures.append("%d bit errors, the reference bound allows %d" % (errors, allowed))

    # Latency from the ADC beat to the LLR beat holding its symbols
    if matched:
        beat_index, beat_cycle = vectors.read_beat_log(out / "adc_log.txt")
        cycle_of_beat = dict(zip(beat_index.tolist(), beat_cycle.tolist()))
        latencies = []
        total = superframes * framing.SUPERFRAME
        beats = framing.SUPERFRAME // symbols
        for start, index, _ in matched:
            for offset in range(beats):
                last_symbol = index * framing.SUPERFRAME + (offset + 1) * symbols - 1
                stream_index = (last_symbol - start_symbol) % total
                adc_beat = (2 * stream_index + 1) // (2 * symbols)
                if adc_beat in cycle_of_beat:
                    latencies.append(record["cycle"][start + offset] - cycle_of_beat[adc_beat])
        if latencies:
            latencies = np.array(latencies)
            result["latency_cycles"] = [int(latencies.min()), float(latencies.mean()),
                                        int(latencies.max())]
            print("check: latency from ADC beat to LLR beat %d to %d cycles, mean %.1f"
                  % (latencies.min(), latencies.max(), latencies.mean()))

    (out / "result.json").write_text(json.dumps(result, indent=1))
    for failure in failures:
        print("check: FAIL %s" % failure)
    if failures:
        raise SystemExit(1)
    print("check: passed")
