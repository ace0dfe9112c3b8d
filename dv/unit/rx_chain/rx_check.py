# Checks of the equalizer to LLR chain tests

import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import toptest  # noqa: E402
import vectors  # noqa: E402

FREQ_ONE_TURN = 2 ** 24
CMA_THRESHOLD = {"qpsk": 4096, "16qam": 5200}
# Equalizer output per unit of the odd-integer grid, and its mean power
LEVEL = {"qpsk": 512, "16qam": 256}
TARGET_POWER = {"qpsk": 2 * 512 ** 2, "16qam": 10 * 256 ** 2}

# Limits, from the unit pages and from theory at the link's Es/N0
POWER_TOLERANCE = 0.2
MODULUS_SPREAD = 0.3
# 16QAM uses only inner and outer ring pairs, about a quarter of the differences, so
# its coarse estimate is held only to the fine loop's pull-in range of the carrier page
COARSE_TURNS = {"qpsk": 1e-4, "16qam": 2e-3}
FINE_TURNS = 2e-5
SNR_ALLOWANCE_DB = 3.0
TAIL_BEATS = 1000
DELAY_SEARCH = 256


class Checks:
    def __init__(self):
        self.count = 0
        self.failures = []

    def expect(self, condition, text):
        self.count += 1
        print("check: %s %s" % ("ok  " if condition else "FAIL", text), flush=True)
        if not condition:
            self.failures.append(text)


def read_symbols(path, symbols):
    """Symbol log as (cycles, complex (2, beats * symbols))."""
    data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    values = data[:, 1:].reshape(len(data), 2, symbols, 2)
    stream = (values[..., 0] + 1j * values[..., 1]).transpose(1, 0, 2).reshape(2, -1)
    return data[:, 0], stream


def quadrant(points):
    return (np.round(np.angle(points * np.exp(-1j * np.pi / 4)) / (np.pi / 2)).astype(int)) % 4


def align(stream, sent):
    """Delay, polarization map and quadrant offset of the received stream against the sent one."""
    best = None
    length = min(4096, stream.shape[1] - 2 * DELAY_SEARCH)
    window = slice(stream.shape[1] - length - DELAY_SEARCH, stream.shape[1] - DELAY_SEARCH)
    got = quadrant(stream[:, window])
    for delay in range(-DELAY_SEARCH, DELAY_SEARCH):
        for swap in (0, 1):
            score = 0
            offsets = []
            for pol in range(2):
                start = window.start - delay
                ref = quadrant(sent[pol ^ swap, start:start + length])
                difference = np.bincount((got[pol] - ref) % 4, minlength=4)
                score += difference.max()
                offsets.append(int(difference.argmax()))
            if best is None or score > best[0]:
                best = (score, delay, swap, offsets)
    return best[1], best[2], best[3], best[0] / (2 * length)


def main():
    args = toptest.options(sys.argv[1:], check=True)
    out = pathlib.Path(args.out)
    symbols = args.symbols_per_beat
    checks = Checks()
    tx, meta = vectors.load_truth(out)
    mode = meta["mode"]
    width = 2 if mode == "qpsk" else 4
    notes = toptest.read_notes(out)
    status = np.loadtxt(out / "status.txt", dtype=np.int64, ndmin=2)
    print("check: %d status lines, offset %.2f GHz, linewidth %.0f kHz, %.0f dB"
          % (len(status), meta["freq_offset_hz"] / 1e9, meta["linewidth_hz"] / 1e3,
             meta["snr_db"]), flush=True)
    played = notes["beats_played"][-1]
    checks.expect(played == meta["beats"], "all %d beats played" % meta["beats"])

    # Equalizer convergence
    cma = notes["cma_done_beat"][-1] - notes["cma_beat"][-1]
    for name, column in (("X", 2), ("Y", 15)):
        power = status[-TAIL_BEATS:, column]
        print("check: CMA below %d after %d beats, final error power of %s %d to %d"
              % (CMA_THRESHOLD[mode], cma, name, power.min(), power.max()))
        checks.expect(power.max() < CMA_THRESHOLD[mode],
                      "error power of %s stays below %d" % (name, CMA_THRESHOLD[mode]))
    _, equalized = read_symbols(out / "mimo.txt", symbols)
    tail = equalized[:, -TAIL_BEATS * symbols:]
    mean_power = np.mean(np.abs(tail) ** 2, axis=1)
    spread = np.std(np.abs(tail) ** 2, axis=1) / mean_power
    print("check: equalizer output power %s of %d, modulus spread %s"
          % (np.round(mean_power).astype(int), TARGET_POWER[mode], np.round(spread, 3)))
    checks.expect(np.all(np.abs(mean_power / TARGET_POWER[mode] - 1) < POWER_TOLERANCE),
                  "equalizer output at the %s level within %.0f %%"
                  % (mode, 100 * POWER_TOLERANCE))
    if mode == "qpsk":
        checks.expect(np.all(spread < MODULUS_SPREAD), "equalizer output on one ring")

    # NCO frequency against the true offset
    truth = meta["freq_offset_hz"] / meta["symbol_rate"] * FREQ_ONE_TURN
    coarse = notes["coarse_freq"][-1]
    fine = np.mean(status[-TAIL_BEATS:, 4])
    window = TAIL_BEATS * symbols
    wander = 3 * math.sqrt(2 * math.pi * meta["linewidth_hz"] / meta["symbol_rate"] * window) \
        / (2 * math.pi * window)
    fine_limit = (FINE_TURNS + wander) * FREQ_ONE_TURN
    print("check: true offset %.0f, coarse %d, fine mean %.0f, fine limit %.0f (freq_t LSB)"
          % (truth, coarse, fine, fine_limit))
    checks.expect(abs(coarse - truth) < COARSE_TURNS[mode] * FREQ_ONE_TURN,
                  "coarse estimate within %.0e turn per symbol" % COARSE_TURNS[mode])
    checks.expect(abs(fine - truth) < fine_limit, "fine loop frequency within the limit")

    # Carrier phase: constellation, ambiguity and continuity after the phase recovery
    cpr_cycles, recovered = read_symbols(out / "cpr.txt", symbols)
    delay, swap, offsets, agreement = align(recovered, tx["points"])
    print("check: phase recovery output delayed %d symbols, polarizations %s, quadrant offsets %s,"
          " %.4f agree" % (delay, "swapped" if swap else "straight", offsets, agreement))
    lock = notes["lock_beat"][-1]
    checks.expect(lock >= 0, "frame lock reached")
    first = (notes["search_beat"][-1] + 1) * symbols
    sent = np.zeros_like(recovered)
    for pol in range(2):
        source = np.roll(tx["points"][pol ^ swap], delay)
        sent[pol] = source[:recovered.shape[1]] * (1j ** offsets[pol]) * LEVEL[mode]
    error = recovered[:, first:] - sent[:, first:]
    snr = 10 * np.log10(np.mean(np.abs(sent[:, first:]) ** 2) / np.mean(np.abs(error) ** 2))
    print("check: phase recovery output SNR %.2f dB from frame search on" % snr)
    checks.expect(snr > meta["snr_db"] - SNR_ALLOWANCE_DB,
                  "phase recovery output SNR above %.1f dB" % (meta["snr_db"] - SNR_ALLOWANCE_DB))
    slips = 0
    for pol in range(2):
        got = quadrant(recovered[pol, first:])
        ref = quadrant(np.roll(tx["points"][pol ^ swap], delay)[first:recovered.shape[1]])
        blocks = ((got - ref) % 4)[: (len(got) // 64) * 64].reshape(-1, 64)
        majority = np.array([np.bincount(block, minlength=4).argmax() for block in blocks])
        slips += int(np.sum(majority[1:] != majority[:-1]))
    print("check: %d quadrant changes of the phase recovery output from frame search on" % slips)
    checks.expect(slips == 0, "carrier phase continuous")

    # Frame synchronizer status
    final = status[-1]
    print("check: fsync word_found %d, locked %d, quadrants %d %d, slips %d, pilot errors %d of %d"
          % tuple(final[7:14]))
    checks.expect(final[8] == 1, "frame lock held to the end")
    checks.expect(final[11] == 0, "no frame slips")
    checks.expect(final[12] == 0, "no pilot errors")
    if lock >= 0:
        print("check: frame lock %d beats after the search began, %d beats from reset"
              % (lock - notes["search_beat"][-1], lock))

    # Decisions at the frame synchronizer output
    fsync = np.loadtxt(out / "fsync.txt", dtype=np.int64, ndmin=2)
    values = fsync[:, 4:].reshape(len(fsync), 2, symbols, 3)
    framed = (values[..., 0] + 1j * values[..., 1]).transpose(1, 0, 2).reshape(2, -1)
    starts = np.flatnonzero(fsync[:, 1])
    superframe_beats = framing.SUPERFRAME // symbols
    transmitted = toptest.transmitted_superframes(tx, meta)
    data = framing.symbol_kinds() == framing.KIND_DATA
    fsync_errors = 0
    fsync_bits = 0
    for start in starts:
        if start + superframe_beats > len(fsync):
            continue
        points = framed[:, start * symbols:(start + superframe_beats) * symbols]
        bits = framing.gray_demap_bits(points / LEVEL[mode], mode)[:, data, :width]
        errors = [int(np.sum(bits != transmitted[:, index, data, :width]))
                  for index in range(meta["superframes"])]
        best = int(np.argmin(errors))
        print("check: frame-sync beat %d holds superframe %d, %d bit errors"
              % (start, best, errors[best]))
        fsync_errors += errors[best]
        fsync_bits += bits.size
    checks.expect(fsync_bits > 0, "complete superframes at the frame-sync output")

    # Decoded bits against the transmitted bits
    matched, errors, bits, failures, record, _ = toptest.match_superframes(out, symbols)
    for failure in failures:
        checks.expect(False, failure)
    bound = toptest.gray_ber(mode, meta["snr_db"] - SNR_ALLOWANCE_DB)
    allowed = toptest.poisson_upper(bound * bits)
    print("check: LLR bit errors %d of %d, frame-sync hard errors %d of %d, bound %.2e,"
          " %d allowed" % (errors, bits, fsync_errors, fsync_bits, bound, allowed))
    checks.expect(len(matched) >= 3, "at least three complete superframes decoded")
    checks.expect(errors <= allowed, "LLR bit errors within the bound")
    checks.expect(fsync_errors <= toptest.poisson_upper(bound * max(fsync_bits, 1)),
                  "frame-sync decisions within the bound")
    checks.expect(notes["sink_mismatches"][-1] == 0, "LLR framing mask and mode as framed")

    print("check: %d checks, %d failed" % (checks.count, len(checks.failures)))
    if checks.failures:
        raise SystemExit(1)
    print("TEST PASSED")
