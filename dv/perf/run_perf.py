#!/usr/bin/env python3
"""Use-case runs at 128 symbols per beat"""

import argparse
import concurrent.futures
import dataclasses
import json
import math
import os
import pathlib
import subprocess
import sys
import threading
import time

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import channel  # noqa: E402
import framing  # noqa: E402
import reference  # noqa: E402
import toptest  # noqa: E402
import vectors  # noqa: E402

sys.path.insert(0, str(ROOT / "dv" / "perf"))
import slip_truth  # noqa: E402

PERF_TEST = ROOT / "dv" / "top" / "top_perf"
CAPTURE_TEST = ROOT / "dv" / "top" / "top_capture_backpressure"
SUPERFRAME = framing.SUPERFRAME
PILOT_SPACING = framing.PILOT_SPACING
DATA_SYMBOLS = int(np.sum(framing.symbol_kinds() == framing.KIND_DATA))

TARGET_BER = 2e-2
CLOSED_FORM_MARGIN_DB = 1.0
MODEL_MARGIN_DB = 0.3
ACQUISITION_BEATS = 20000
# Lock window with the dispersion fixed. The centring step alone takes up to about 3,100 beats
# at P = 128, and the 16QAM CMA step follows it
FIXED_LOCK_BEATS = 6144
# A seeded SOP case stops three superframes after lock, so its window costs only a longer file
SOP_LOCK_BEATS = 8192
ROTATION_PENALTY_DB = 0.5
SOP_COUNT = 50
COLD_SEEDS = 10
CORRUPTED_PER_SLIP = 128
SNR_ACCURACY_DB = 0.3
# MON_SNR is referred to the pilots, which sit on the 16QAM corners (18 against 10)
PILOT_GAIN_DB = {"qpsk": 0.0, "16qam": 10 * math.log10(18 / 10)}
CD_ACCURACY_PS_NM = 100
SETTLE_SUPERFRAMES = 2
WORST_CD_PS_NM = 2400.0
# A quick try below P = 128 takes the P = 16 tests' dispersion, which locks within the windows
SMALL_CD_PS_NM = 100.0
OFFSET_HZ = 2.5e9

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print("perf: " + text, flush=True)


def use_case_link(mode, cd_ps_nm, offset_hz, snr_db, **extra):
    """The requirements' channel: 50 ps DGD, 1.5 dB PDL, 500 kHz combined linewidth."""
    return channel.Channel(mode=mode, cd_ps_nm=cd_ps_nm, dgd_ps=50.0, pdl_db=1.5, sop="random",
                           freq_offset_hz=offset_hz, linewidth_hz=500e3, snr_db=snr_db,
                           adc_rms=32.0, **extra)


def differential_qpsk_ber(snr_db):
    """Gray QPSK with differential decoding of the quadrant: 2p(1 - p) of the coherent p."""
    coherent = toptest.qpsk_ber(snr_db)
    return 2 * coherent * (1 - coherent)


def closed_form_snr(mode, differential=False, ber=TARGET_BER):
    if not differential:
        return toptest.snr_of_ber(mode, ber)
    low, high = -10.0, 40.0
    for _ in range(80):
        middle = (low + high) / 2
        if differential_qpsk_ber(middle) > ber:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def snr_at(points, target=TARGET_BER):
    """SNR where log BER crosses the target, by linear interpolation between neighbours."""
    points = sorted((snr, ber) for snr, ber in points if ber is not None and ber > 0)
    for (snr_low, ber_low), (snr_high, ber_high) in zip(points, points[1:]):
        if ber_low >= target >= ber_high:
            slope = (math.log10(ber_high) - math.log10(ber_low)) / (snr_high - snr_low)
            return snr_low + (math.log10(target) - math.log10(ber_low)) / slope
    return None


@dataclasses.dataclass
class Case:
    """One sample file, played from reset (cold) or straight after the case before it."""
    name: str
    link: channel.Channel
    superframes: int
    seed: int
    settings: dict
    schedule: tuple = ()
    model: bool = False
    los_threshold: bool = False
    carrier_log: bool = False


@dataclasses.dataclass
class Shard:
    """Cases that one simulation plays in order."""
    name: str
    cases: list
    testbench: pathlib.Path = PERF_TEST
    parts: tuple = ()


class Run:
    name = ""
    criterion = ""

    def __init__(self, options):
        self.options = options
        self.symbols = options.symbols_per_beat
        self.quick = options.quick
        self.folder = pathlib.Path(options.build) / self.name
        self.failures = []
        self.figures = {}

    def dispersion(self):
        return SMALL_CD_PS_NM if self.quick and self.symbols < 128 else WORST_CD_PS_NM

    def superframes_for_beats(self, beats):
        return -(-beats * self.symbols // SUPERFRAME)

    def shards(self):
        raise NotImplementedError

    def check(self, shards):
        raise NotImplementedError

    def fail(self, text):
        self.failures.append(text)
        say("%s: FAIL %s" % (self.name, text))


def stepped(link, start_symbol, schedule):
    """The link with the noise stepped at the superframe boundaries of schedule."""
    steps = tuple((max(0, first * SUPERFRAME - start_symbol), snr) for first, snr in schedule[1:])
    return dataclasses.replace(link, snr_db=schedule[0][1], snr_steps=steps,
                               start_symbol=start_symbol)


def case_record(case, symbols):
    """Everything that goes into the files of one case, to tell whether they can be reused."""
    return json.loads(json.dumps({"link": json.loads(case.link.to_json()), "seed": case.seed,
                                  "superframes": case.superframes, "symbols_per_beat": symbols,
                                  "schedule": list(case.schedule), "settings": case.settings,
                                  "los_threshold": case.los_threshold}, default=float))


def reusable(case, folder, symbols):
    """Beats of the files that an earlier call wrote for exactly this case, or None."""
    names = ("case.json", "run.json", "adc.hex", "tx.npz", "settings.txt")
    if not all((folder / name).exists() for name in names):
        return None
    if json.loads((folder / "case.json").read_text()) != case_record(case, symbols):
        return None
    return json.loads((folder / "run.json").read_text())["beats"]


def generate(case, folder, symbols, reuse=False):
    """Write the sample file, the truth and the testbench settings of one case."""
    folder.mkdir(parents=True, exist_ok=True)
    for pattern in ("*llr.txt", "*adc_log.txt", "notes.txt", "capture_*.txt", "result.json"):
        for stale in folder.glob(pattern):
            stale.unlink()
    beats = reusable(case, folder, symbols) if reuse else None
    if beats is not None:
        return beats
    (folder / "case.json").unlink(missing_ok=True)
    adc, tx = channel.build(case.link, case.superframes, case.seed)
    beats = vectors.write_adc(folder / "adc.hex", adc, 2 * symbols)
    vectors.save_truth(folder, tx, case.link, {"seed": case.seed,
                                                 "superframes": case.superframes,
                                                 "symbols_per_beat": symbols, "beats": beats,
                                                 "schedule": list(case.schedule)})
    settings = {"cd_ps_nm": round(case.link.cd_ps_nm), "mode": int(case.link.mode == "16qam"),
                "diff_decode": int(case.link.diff_encode), "fe_gain": 512}
    if case.los_threshold:
        settings["los_threshold"] = int(256 * np.mean(adc.astype(float) ** 2) / 10)
    settings.update(case.settings)
    toptest.write_settings(folder, settings)
    (folder / "case.json").write_text(json.dumps(case_record(case, symbols), indent=1))
    return beats


def reached_end(text):
    """Whether the last pass of the testbench in a log reached its verdict.

    The simulator can start a run again from time 0 after the verdict, and the new pass
    rewrites the notes, so a verdict counts only if no line of cycle 0 follows it.
    """
    lines = text.splitlines()
    verdicts = [number for number, line in enumerate(lines)
                if line.strip() in ("TEST PASSED", "TEST FAILED")]
    starts = [number for number, line in enumerate(lines) if line.startswith("[0] ")]
    return bool(verdicts) and (not starts or verdicts[-1] > starts[-1])


def run_simulator(test, symbols, data, seed, log_path, name, stale=()):
    """Run the simulator once more if the system killed it, which a full memory does.

    Returns the exit code, whether the testbench reached its end, and the log.
    """
    runner = os.environ.get("CHD_SIM_RUN")
    if not runner:
        raise RuntimeError("CHD_SIM_RUN is not set; run through make perf")
    for attempt in range(2):
        for path in stale:
            path.unlink(missing_ok=True)
        with open(log_path, "w") as log:
            result = subprocess.run([runner, str(test / "test.f"), str(symbols), str(data),
                                     str(seed)], cwd=data, stdout=log, stderr=subprocess.STDOUT)
        text = pathlib.Path(log_path).read_text(errors="replace")
        finished = reached_end(text)
        if result.returncode != -9 or attempt or finished:
            return result.returncode, finished, text
        say("%s: the simulator was killed (signal 9), starting it once more" % name)
    return result.returncode, finished, text


def simulate(shard, folder, symbols, cycles):
    """Run one shard's cases in one simulation."""
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "cases.txt").write_text("".join("%s\n" % case for case in shard["folders"]))
    toptest.write_settings(folder, dict(shard["settings"], watchdog_cycles=cycles))
    stale = [case / name for case in shard["folders"] for name in ("notes.txt", "llr.txt")]
    return run_simulator(shard["testbench"], symbols, folder, shard["seed"], folder / "sim.log",
                         folder.name, stale)


def read_notes(folder):
    return toptest.read_notes(folder)


def case_finished(folder):
    """Whether the testbench reached the end of a case, where it notes the beats played."""
    return "beats_played" in read_notes(folder)


def last(notes, name, default=None):
    return notes[name][-1] if name in notes else default


def segment_of(schedule, index, settle=SETTLE_SUPERFRAMES):
    """Segment number of a transmitted superframe, or None inside a segment's settling."""
    for number in range(len(schedule) - 1, -1, -1):
        first = schedule[number][0]
        if index >= first:
            return number if index >= first + settle else None
    return None


def width_of(mode):
    return 2 if mode == "qpsk" else 4


def segment_ber(schedule, entries, mode):
    """Bit errors and bits per segment, from (transmitted superframe, bit errors) entries."""
    bits_per_superframe = DATA_SYMBOLS * 2 * width_of(mode)
    totals = [[0, 0] for _ in schedule]
    for index, wrong in entries:
        number = segment_of(schedule, index)
        if number is not None:
            totals[number][0] += wrong
            totals[number][1] += bits_per_superframe
    return totals


def model_superframes(folder, meta):
    """(transmitted superframe, bit errors) of every superframe out of the floating-point model."""
    tx, _ = vectors.load_truth(folder)
    symbols = meta["symbols_per_beat"]
    settings = dict(line.split() for line in (folder / "settings.txt").read_text().splitlines())
    adc = vectors.read_adc(folder / "adc.hex", 2 * symbols)
    chain = reference.run_chain(adc, symbols, meta["cd_ps_nm"], meta["mode"],
                                bool(meta["diff_encode"]), int(settings.get("fe_gain", 256)))
    sent = toptest.transmitted_superframes(tx, meta)
    data = framing.symbol_kinds() == framing.KIND_DATA
    width = width_of(meta["mode"])
    entries = []
    for _, _, llr in chain.superframes[1:]:
        got = (llr.transpose(1, 0, 2) < 0).astype(np.int8)[:, data, :width]
        rates = [np.mean(got != sent[:, index, data, :width])
                 for index in range(meta["superframes"])]
        best = int(np.argmin(rates))
        if rates[best] <= 0.25:
            entries.append((best, int(np.sum(got != sent[:, best, data, :width]))))
    return entries, [step for step, _ in chain.steps]


def design_superframes(folder, symbols, may_fail=None):
    matched, _, _, problems, record, meta = toptest.match_superframes(folder, symbols,
                                                                      may_fail=may_fail)
    return matched, problems, record, meta


def conservation(matched, record, symbols):
    """LLR beats from the first to the last matched superframe against whole superframes."""
    if len(matched) < 2:
        return None
    segments = toptest.lock_segments(record)
    first, final = matched[0][0], matched[-1][0]
    beats = SUPERFRAME // symbols
    if segments[first] != segments[final]:
        return None
    return {"llr_symbols": int(final + beats - first) * symbols,
            "superframes_symbols": (matched[-1][1] - matched[0][1] + 1) * SUPERFRAME}


def carrier_log_of(run_folder, case_name):
    """The newest carrier recovery log of the simulations that played a case."""
    found = []
    for cases in run_folder.glob("*_sim/cases.txt"):
        names = [pathlib.Path(line).name for line in cases.read_text().split()]
        log = cases.parent / "carrier.txt"
        if case_name in names and log.exists():
            found.append(log)
    return max(found, key=lambda path: path.stat().st_mtime) if found else None


def slip_report(run, case, notes, matched, record, meta):
    """Real, counted and invented carrier slips of one case after lock, by the slip truth."""
    folder = run.folder / case.name
    log = carrier_log_of(run.folder, case.name)
    if log is None:
        raise ValueError("no carrier recovery log for %s" % case.name)
    lock_cycle = last(notes, "lock_cycle")
    if lock_cycle is None:
        raise ValueError("no frame lock, so no slip truth")
    tx, _ = vectors.load_truth(folder)
    return slip_truth.evaluate(folder, notes, matched, record, meta, tx, lock_cycle, run.symbols,
                               log_path=log, first_cycle=last(notes, "case_cycle", 0),
                               last_cycle=last(notes, "end_cycle"),
                               say=lambda text: say("%s/%s: %s" % (run.name, case.name, text)))


def shifted_windows(matched, record, tx, meta, symbols, window=32):
    """Windows of data symbols that match the transmitted stream one or two symbols off.

    Returns (transmitted superframe, output, first symbol, shift) for every window of
    window data symbols in which a shifted copy of the stream agrees with more symbols
    than the stream in place, and with at least half of them.
    """
    stream = toptest.transmitted_superframes(tx, meta).reshape(2, -1, 4)
    total = stream.shape[1]
    data = np.flatnonzero(framing.symbol_kinds() == framing.KIND_DATA)
    shifts = (-2, -1, 1, 2)
    found = []
    for start, index, _, _ in matched:
        got = toptest.decoded_bits(record, start, symbols, 4)[:, data]
        place = index * SUPERFRAME + data
        for output in range(2):
            agree = {shift: np.all(got[output] == stream[output, (place + shift) % total], axis=1)
                     for shift in (0,) + shifts}
            for first in range(0, len(data) - window + 1, window // 2):
                span = slice(first, first + window)
                in_place = int(agree[0][span].sum())
                count, shift = max((int(agree[shift][span].sum()), shift) for shift in shifts)
                if count > in_place and count >= window // 2:
                    found.append((index, output, int(data[first]), shift))
    return found


def mon_snr_by_segment(notes, matched, record, schedule, name="mon_snr",
                       settle=SETTLE_SUPERFRAMES):
    """Median of a monitor reading while each segment's settled superframes left the LLR port."""
    values = np.array(notes.get(name, []), dtype=float) / 256
    cycles = np.array(notes.get("mon_snr_cycle", []), dtype=np.int64)
    result = []
    for number, (_, snr) in enumerate(schedule):
        spans = [record["cycle"][start] for start, index, _, _ in matched
                 if segment_of(schedule, index, settle) == number]
        if not spans or not len(values):
            result.append(None)
            continue
        inside = values[(cycles >= min(spans)) & (cycles <= max(spans) + 200)]
        result.append(float(np.median(inside)) if len(inside) else None)
    return result


def input_snr_by_segment(notes, schedule, start_symbol, symbols):
    """Median MON_INPUT_SNR of each segment, read where the last two windows lie in it.

    The input SNR comes from the ADC samples, which run about 190 cycles ahead of the LLR port,
    three superframes at P = 128, so its readings are placed by the ADC beat.
    """
    values = np.array(notes.get("mon_input_snr", []), dtype=float) / 256
    if "mon_snr_beat" in notes:
        beats = np.array(notes["mon_snr_beat"], dtype=np.int64)
    else:
        # Runs before the beat was noted read at full rate from the lock on
        offset = last(notes, "lock_cycle", 0) - last(notes, "lock_beat", 0)
        beats = np.array(notes.get("mon_snr_cycle", []), dtype=np.int64) - offset
    window = 2 ** 15 // symbols
    result = []
    for number, (first, _) in enumerate(schedule):
        begin = (first * SUPERFRAME - start_symbol) / symbols
        end = ((schedule[number + 1][0] * SUPERFRAME - start_symbol) / symbols
               if number + 1 < len(schedule) else math.inf)
        inside = values[(beats >= begin + 2 * window) & (beats <= end)] if len(values) else []
        result.append(float(np.median(inside)) if len(inside) else None)
    return result


class SweepRun(Run):
    """BER against SNR after a lock at high SNR, for the design and the model."""
    mode = "16qam"
    acquisition_snr = 20.0
    acquisition_beats = FIXED_LOCK_BEATS
    segment_superframes = 36
    offsets = (-0.25, 0.25, 0.75, 1.25, 1.75)
    reports_slips = False

    def variants(self):
        raise NotImplementedError

    def schedule(self, differential):
        closed = closed_form_snr(self.mode, differential)
        first = self.superframes_for_beats(self.acquisition_beats)
        length = 4 if self.quick else self.segment_superframes
        points = [(first + number * length, round(closed + offset, 2))
                  for number, offset in enumerate(self.offsets)]
        return ((0, self.acquisition_snr),) + tuple(points), first + len(self.offsets) * length

    def shards(self):
        shards = []
        for name, cd, offset, seed, differential, extra in self.variants():
            schedule, superframes = self.schedule(differential)
            start = int(np.random.default_rng(seed).integers(0, SUPERFRAME))
            link = stepped(use_case_link(self.mode, cd, offset, None, diff_encode=differential,
                                         **extra), start, schedule)
            settings = {"lock_beats": self.acquisition_beats}
            shards.append(Shard(name, [Case(name, link, superframes, seed, settings, schedule,
                                            model=True, carrier_log=self.reports_slips)]))
        return shards

    def slips_after_lock(self, case, notes, matched, record, meta):
        """Slip truth of a sweep, reported beside the criterion rather than judged."""
        try:
            figures = slip_report(self, case, notes, matched, record, meta)
        except (OSError, ValueError) as error:
            self.fail("%s: slip truth could not be formed: %s" % (case.name, error))
            return None
        figures.pop("problems")
        say("%s: FSYNC_SLIP_COUNT rose by %d after lock, %d of them real and %d invented; "
            "%d real slips, %d not counted, %d excursions between pilots" % (
                case.name, figures["counted_slips"], figures["counted_real"],
                figures["invented_slips"], figures["real_slips"], len(figures["missed_slips"]),
                figures["between_pilot_excursions"]))
        return figures

    def sweep(self, case, folder, differential):
        """Figures of one sweep: points, SNR at the target, distances to the bounds."""
        notes = read_notes(folder)
        matched, problems, record, meta = design_superframes(folder, self.symbols)
        for problem in problems:
            self.fail("%s: %s" % (case.name, problem))
        schedule = case.schedule
        design = segment_ber(schedule, [(index, wrong) for _, index, wrong, _ in matched],
                             self.mode)
        entries, steps = model_superframes(folder, meta)
        model = segment_ber(schedule, entries, self.mode)
        closed = closed_form_snr(self.mode, differential)
        points = []
        for number, (first, snr) in enumerate(schedule):
            if number == 0:
                continue
            point = {"snr_db": snr, "design_errors": design[number][0],
                     "design_bits": design[number][1], "model_errors": model[number][0],
                     "model_bits": model[number][1]}
            point["design_ber"] = (design[number][0] / design[number][1] if design[number][1]
                                   else None)
            point["model_ber"] = model[number][0] / model[number][1] if model[number][1] else None
            point["closed_form_ber"] = (differential_qpsk_ber(snr) if differential
                                        else toptest.gray_ber(self.mode, snr))
            points.append(point)
            say("%s: %.2f dB, design BER %s over %d bits, model BER %s over %d bits, "
                "closed form %.3e"
                % (case.name, snr, "%.3e" % point["design_ber"] if point["design_ber"] is not None
                   else "none", point["design_bits"], "%.3e" % point["model_ber"]
                   if point["model_ber"] is not None else "none", point["model_bits"],
                   point["closed_form_ber"]))
        design_snr = snr_at([(p["snr_db"], p["design_ber"]) for p in points])
        model_snr = snr_at([(p["snr_db"], p["model_ber"]) for p in points])
        figures = {"points": points, "closed_form_snr_db": closed, "design_snr_db": design_snr,
                   "model_snr_db": model_snr, "lock_beat": last(notes, "lock_beat"),
                   "model_steps": steps, "superframes_matched": len(matched),
                   "tr_overflow_count": last(notes, "tr_overflow_count"),
                   "lock_lost_beats": notes.get("lock_lost_beat", [])}
        for problem in toptest.latency_checks(folder, matched, record, meta, figures):
            self.fail("%s: %s" % (case.name, problem))
        if last(notes, "lock_beat") is None:
            self.fail("%s: no frame lock in the acquisition segment" % case.name)
        if design_snr is None:
            self.fail("%s: the design's points do not bracket BER %.0e" % (case.name, TARGET_BER))
        elif design_snr - closed > CLOSED_FORM_MARGIN_DB:
            self.fail("%s: %.2f dB from the closed form, at most %.1f" % (case.name,
                      design_snr - closed, CLOSED_FORM_MARGIN_DB))
        if model_snr is None:
            self.fail("%s: the model's points do not bracket BER %.0e" % (case.name, TARGET_BER))
        elif design_snr is not None and design_snr - model_snr > MODEL_MARGIN_DB:
            self.fail("%s: %.2f dB from the model, at most %.1f" % (case.name,
                      design_snr - model_snr, MODEL_MARGIN_DB))
        if design_snr is not None:
            figures["design_minus_closed_form_db"] = design_snr - closed
        if design_snr is not None and model_snr is not None:
            figures["design_minus_model_db"] = design_snr - model_snr
        if figures["tr_overflow_count"]:
            self.fail("%s: TR_OVERFLOW_COUNT %d" % (case.name, figures["tr_overflow_count"]))
        if figures["lock_lost_beats"]:
            self.fail("%s: frame lock lost at ADC beats %s" % (case.name,
                                                               figures["lock_lost_beats"]))
        figures["mon_snr_db"] = mon_snr_by_segment(notes, matched, record, schedule)
        if self.reports_slips:
            figures["slip_truth"] = self.slips_after_lock(case, notes, matched, record, meta)
        counted = conservation(matched, record, self.symbols)
        figures["conservation"] = counted
        if counted is None:
            self.fail("%s: no single lock holds the matched superframes" % case.name)
        elif counted["llr_symbols"] != counted["superframes_symbols"]:
            self.fail("%s: %d LLR symbols carry %d superframe symbols" % (
                case.name, counted["llr_symbols"], counted["superframes_symbols"]))
        say("%s: design %s dB, model %s dB, closed form %.2f dB at BER %.0e" % (
            case.name, "%.2f" % design_snr if design_snr is not None else "none",
            "%.2f" % model_snr if model_snr is not None else "none", closed, TARGET_BER))
        return figures


class UseCase1(SweepRun):
    name = "uc1"
    segment_superframes = 37
    reports_slips = True
    criterion = ("DP-16QAM at full rate, 2,400 ps/nm of both signs: no overflow, symbols "
                 "conserved, SNR at BER 2e-2 within 1.0 dB of the closed form and 0.3 dB of "
                 "the model")

    def variants(self):
        return (("uc1_plus", self.dispersion(), OFFSET_HZ, 11, False, {}),
                ("uc1_minus", -self.dispersion(), -OFFSET_HZ, 12, False, {}))

    def check(self, shards):
        for shard in shards:
            case = shard.cases[0]
            figures = self.sweep(case, self.folder / case.name, False)
            played = case.superframes * SUPERFRAME
            figures["symbols_played"] = played
            if played < 2_000_000 and not self.quick:
                self.fail("%s: %d symbols played, 2M needed" % (case.name, played))
            self.figures[case.name] = figures


class UseCase2(SweepRun):
    name = "uc2"
    criterion = ("DP-QPSK on the Viterbi-Viterbi path, plain and differential: SNR at BER "
                 "2e-2 within 1.0 dB of the closed form (2p(1-p) when differential) and "
                 "0.3 dB of the model")
    mode = "qpsk"
    acquisition_snr = 12.0
    acquisition_beats = FIXED_LOCK_BEATS
    segment_superframes = 16

    def variants(self):
        return (("uc2_plain", WORST_CD_PS_NM, OFFSET_HZ, 21, False, {}),
                ("uc2_differential", -WORST_CD_PS_NM, -OFFSET_HZ, 22, True, {}))

    def check(self, shards):
        for shard in shards:
            case = shard.cases[0]
            differential = case.link.diff_encode
            self.figures[case.name] = self.sweep(case, self.folder / case.name, differential)


class UseCase4(SweepRun):
    name = "uc4"
    criterion = ("100 krad/s SOP rotation adds at most 0.5 dB at BER 2e-2 with no loss of lock, "
                 "and none of 50 seeded SOPs converges singular")
    acquisition_beats = FIXED_LOCK_BEATS
    segment_superframes = 16
    offsets = (0.25, 0.75, 1.25, 1.75)
    reports_slips = True

    def variants(self):
        return (("uc4_still", self.dispersion(), OFFSET_HZ, 41, False, {}),
                ("uc4_rotation", self.dispersion(), OFFSET_HZ, 41, False,
                 {"sop_rate_rad_s": 1e5}))

    def shards(self):
        shards = super().shards()
        for shard in shards:
            shard.cases[0].model = False
        count = min(6 if self.quick else SOP_COUNT, self.options.limit or SOP_COUNT)
        superframes = self.superframes_for_beats(SOP_LOCK_BEATS) + 4
        cases = []
        for number in range(count):
            seed = 101 + number
            link = use_case_link(self.mode, self.dispersion(), OFFSET_HZ, 20.0)
            cases.append(Case("sop_%02d" % number, link, superframes, seed,
                              {"lock_beats": SOP_LOCK_BEATS, "stop_superframes": 3}))
        groups = 3 if self.quick else 5
        for group in range(groups):
            if cases[group::groups]:
                shards.append(Shard("sop_group_%d" % group, cases[group::groups]))
        return shards

    def sweep_only(self, case):
        """Design points alone; the rotation's penalty is against the still channel."""
        folder = self.folder / case.name
        notes = read_notes(folder)
        matched, problems, record, meta = design_superframes(folder, self.symbols)
        for problem in problems:
            self.fail("%s: %s" % (case.name, problem))
        design = segment_ber(case.schedule, [(index, wrong) for _, index, wrong, _ in matched],
                             self.mode)
        points = [(snr, design[number][0] / design[number][1] if design[number][1] else None)
                  for number, (_, snr) in enumerate(case.schedule) if number]
        for snr, ber in points:
            say("%s: %.2f dB, design BER %s" % (case.name, snr,
                                                 "%.3e" % ber if ber is not None else "none"))
        lost = notes.get("lock_lost_beat", [])
        if last(notes, "lock_beat") is None:
            self.fail("%s: no frame lock in the acquisition segment" % case.name)
        if lost:
            self.fail("%s: frame lock lost at ADC beats %s" % (case.name, lost))
        return {"points": points, "design_snr_db": snr_at(points), "lock_lost_beats": lost,
                "bits_per_point": [design[number][1] for number in range(1, len(design))],
                "slip_truth": self.slips_after_lock(case, notes, matched, record, meta)}

    def sop_case(self, case):
        """Lock, and each output carrying its own polarization."""
        folder = self.folder / case.name
        notes = read_notes(folder)
        result = {"lock_beat": last(notes, "lock_beat"), "acq_beats": last(notes, "acq_beats"),
                  "fsync_status": last(notes, "fsync_status")}
        if result["lock_beat"] is None:
            result["problem"] = "no frame lock within %d ADC beats" % case.settings["lock_beats"]
            return result
        tx, meta = vectors.load_truth(folder)
        record = vectors.read_llr(folder / "llr.txt", self.symbols)
        sent = toptest.transmitted_superframes(tx, meta)
        data = framing.symbol_kinds() == framing.KIND_DATA
        outputs = []
        for start in toptest.received_superframes(record, self.symbols):
            got = toptest.decoded_bits(record, start, self.symbols, 4)[:, data]
            best = []
            for output in range(2):
                rates = {(pol, index): np.mean(got[output] != sent[pol, index, data])
                         for pol in range(2) for index in range(meta["superframes"])}
                key = min(rates, key=rates.get)
                best.append((key[0], float(rates[key])))
            outputs.append(best)
        result["outputs"] = outputs
        if not outputs:
            result["problem"] = "no complete superframe after lock"
        elif any(pair[0][0] == pair[1][0] for pair in outputs):
            result["problem"] = "both outputs carry polarization %d (singular)" % outputs[0][0][0]
        elif any(rate > 0.05 for pair in outputs for _, rate in pair):
            result["problem"] = "an output matches its polarization at a bit error rate above 0.05"
        if result["fsync_status"] is not None and result["fsync_status"] >> 8 & 1:
            result["problem"] = "FSYNC_STATUS.singularity set"
        return result

    def check(self, shards):
        sweeps = {}
        for shard in shards[:2]:
            case = shard.cases[0]
            if not (self.folder / case.name / "llr.txt").exists():
                self.fail("%s: not simulated" % case.name)
                sweeps[case.name] = {"design_snr_db": None}
                continue
            sweeps[case.name] = self.sweep_only(case)
        self.figures.update(sweeps)
        still = sweeps["uc4_still"]["design_snr_db"]
        rotating = sweeps["uc4_rotation"]["design_snr_db"]
        if still is None or rotating is None:
            self.fail("the rotation sweeps do not both bracket BER %.0e" % TARGET_BER)
        else:
            penalty = rotating - still
            self.figures["rotation_penalty_db"] = penalty
            say("uc4: rotation penalty %.2f dB at BER %.0e" % (penalty, TARGET_BER))
            if penalty > ROTATION_PENALTY_DB:
                self.fail("rotation penalty %.2f dB, at most %.1f" % (penalty, ROTATION_PENALTY_DB))
        sops = {}
        for shard in shards[2:]:
            for case in shard.cases:
                if not case_finished(self.folder / case.name):
                    self.fail("%s: not simulated to its end" % case.name)
                    continue
                sops[case.name] = self.sop_case(case)
                if "problem" in sops[case.name]:
                    self.fail("%s (seed %d): %s" % (case.name, case.seed,
                                                    sops[case.name]["problem"]))
        self.figures["sops"] = sops
        good = sum("problem" not in entry for entry in sops.values())
        self.figures["sops_locked_distinct"] = good
        say("uc4: %d of %d SOPs lock with distinct outputs" % (good, len(sops)))
        if len(sops) < SOP_COUNT:
            self.fail("%d SOPs run, %d needed" % (len(sops), SOP_COUNT))


class UseCase3(Run):
    name = "uc3"
    criterion = ("cold acquisition with the CD scan over ten seeds, and again after two losses "
                 "of signal with a new CD and offset: at ADC beat 20,000 from reset or from the "
                 "return, frame lock reported and BER at most 2e-2 over the last four "
                 "superframes out before that beat, at use case 1's SNR bound")
    snr_db = None

    def limit(self):
        # Below P = 128 the whole bound costs a few minutes, so a quick try keeps it
        return 2500 if self.quick and self.symbols >= 128 else ACQUISITION_BEATS

    def shards(self):
        closed = closed_form_snr("16qam")
        self.snr_db = round(closed + CLOSED_FORM_MARGIN_DB, 2)
        limit = self.limit()
        shards = []
        seeds = range(31, 31 + min(2 if self.quick else COLD_SEEDS,
                                   self.options.limit or COLD_SEEDS))
        for seed in seeds:
            rng = np.random.default_rng(seed + 5000)
            cases = []
            for part in range(2 if seed < 33 else 1):
                cd = round(float(rng.uniform(-self.dispersion(), self.dispersion())))
                offset = float(rng.uniform(-OFFSET_HZ, OFFSET_HZ))
                extra = {"signal_loss": ((0, SUPERFRAME),)} if part else {}
                link = use_case_link("16qam", cd, offset, self.snr_db, **extra)
                settings = {"cd_scan": 1, "lock_beats": limit + 1000, "judge_beats": limit,
                            "cold": int(part == 0), "expect_loss": part}
                # The file runs past the judged beat, and a return leaves room for the lost
                # superframe and the loss detector
                superframes = self.superframes_for_beats(limit + 1) + 1
                if part:
                    superframes += 1 + self.superframes_for_beats(1024)
                cases.append(Case("seed_%d_%s" % (seed, "return" if part else "cold"), link,
                                  superframes, seed + 100 * part, settings,
                                  los_threshold=True))
            shards.append(Shard("seed_%d" % seed, cases))
        return shards

    def acquisition(self, case, limit):
        """Step counts, lock, scanned CD and the BER of the last four superframes at the bound."""
        folder = self.folder / case.name
        notes = read_notes(folder)
        expected_loss = case.settings["expect_loss"]
        back_cycle = last(notes, "signal_back_cycle")
        may_fail = None
        if expected_loss:
            def may_fail(record, start):
                return back_cycle is None or record["cycle"][start] < back_cycle
        matched, problems, record, meta = design_superframes(folder, self.symbols, may_fail)
        start_beat = last(notes, "signal_back_beat", 0) if expected_loss else 0
        lock = last(notes, "lock_beat")
        judge_beat = last(notes, "judge_beat")
        judge_cycle = last(notes, "judge_cycle")
        judge_status = last(notes, "judge_status")
        result = {"cd_ps_nm": case.link.cd_ps_nm, "offset_hz": case.link.freq_offset_hz,
                  "snr_db": case.link.snr_db, "lock_beat": lock, "start_beat": start_beat,
                  "judge_beat": judge_beat, "acq_beats": last(notes, "acq_beats"),
                  "seq_cd": None, "problems": []}
        steps = notes.get("step", [])
        beats = notes.get("step_beat", [])
        result["steps_entered"] = [(step, beat - start_beat) for step, beat in zip(steps, beats)]
        for step in range(1, 7):
            result["step_beats_%d" % step] = last(notes, "step_beats_%d" % step)
            result["step_beats_%d_at_bound" % step] = last(notes, "judge_step_beats_%d" % step)
        result["lock_lost_beats"] = notes.get("lock_lost_beat", [])
        if expected_loss and back_cycle is None:
            result["problems"].append("the return of signal was not seen")
        if judge_beat is None or judge_cycle is None or judge_status is None:
            result["problems"].append("not judged: the file ended before beat %d" % limit)
            return result
        if judge_beat - start_beat != limit:
            result["problems"].append("judged after %d ADC beats instead of %d"
                                      % (judge_beat - start_beat, limit))
        result["locked_at_bound"] = bool(judge_status >> 2 & 1)
        if lock is not None:
            result["lock_beats"] = lock - start_beat
            seq_cd = last(notes, "seq_cd")
            result["seq_cd"] = seq_cd - (1 << 16) if seq_cd >= 1 << 15 else seq_cd
            result["cd_error_ps_nm"] = result["seq_cd"] - case.link.cd_ps_nm
        if not result["locked_at_bound"]:
            result["problems"].append("no frame lock reported at beat %d (STATUS %08x)"
                                      % (limit, judge_status))

        # Take the last four superframes that left the LLR port by the bound
        frame_beats = SUPERFRAME // self.symbols
        lock_cycle = last(notes, "lock_cycle")
        out = [(start, index, wrong) for start, index, wrong, _ in matched
               if start + frame_beats - 1 < len(record["cycle"])
               and record["cycle"][start + frame_beats - 1] <= judge_cycle
               and (lock_cycle is None or record["cycle"][start] >= lock_cycle)]
        judged = out[-4:]
        bits = len(judged) * DATA_SYMBOLS * 2 * 4
        errors = sum(wrong for _, _, wrong in judged)
        result.update({"superframes_judged": [index for _, index, _ in judged], "bits": bits,
                       "errors": errors, "ber": errors / bits if bits else None,
                       "superframes_after_lock": len(out)})
        for problem in problems:
            result["problems"].append(problem)
        if len(judged) < 4:
            result["problems"].append("%d superframes out after lock by beat %d, four needed"
                                      % (len(judged), limit))
        elif result["ber"] > TARGET_BER:
            result["problems"].append("BER %.3e over the last four superframes before beat %d, "
                                      "at most %.0e" % (result["ber"], limit, TARGET_BER))
        snr = np.array(notes.get("mon_snr", []), dtype=float) / 256
        result["mon_snr_db"] = float(np.median(snr[2:])) if len(snr) > 2 else None
        return result

    def check(self, shards):
        limit = self.limit()
        cases = {}
        for shard in shards:
            for case in shard.cases:
                if not case_finished(self.folder / case.name):
                    self.fail("%s: not simulated to its end" % case.name)
                    continue
                entry = self.acquisition(case, limit)
                cases[case.name] = entry
                for problem in entry["problems"]:
                    self.fail("%s (CD %d ps/nm, %.2f GHz): %s" % (
                        case.name, case.link.cd_ps_nm, case.link.freq_offset_hz / 1e9, problem))
                say("%s: CD %d ps/nm, steps 1 to 6 %s beats at lock and %s at the bound, lock "
                    "after %s beats, scan %s (error %s ps/nm), at beat %d %s, BER %s over "
                    "superframes %s" % (
                        case.name, case.link.cd_ps_nm,
                        [entry["step_beats_%d" % step] for step in range(1, 7)],
                        [entry["step_beats_%d_at_bound" % step] for step in range(1, 7)],
                        entry.get("lock_beats"), entry["seq_cd"], entry.get("cd_error_ps_nm"),
                        limit, "locked" if entry.get("locked_at_bound") else "not locked",
                        "%.3e" % entry["ber"] if entry.get("ber") is not None else "none",
                        entry.get("superframes_judged")))
        self.figures = {"snr_db": self.snr_db, "judge_beat": limit, "cases": cases}
        cold = [name for name in cases if name.endswith("cold")]
        if len(cold) < COLD_SEEDS:
            self.fail("%d cold seeds run, %d needed" % (len(cold), COLD_SEEDS))
        planned = [case.name for shard in shards for case in shard.cases
                   if case.name.endswith("return")]
        returned = [name for name in cases if name.endswith("return")]
        if len(returned) < len(planned) or len(planned) < 2:
            self.fail("%d returns of signal run, %d planned, two needed" % (len(returned),
                                                                             len(planned)))


class UseCase5(Run):
    name = "uc5"
    criterion = ("clock offset of +100 and -100 ppm at 87 % beat duty: timing slips with no "
                 "lost or repeated symbol, by symbol identity against the transmitted stream")

    def shards(self):
        superframes = self.superframes_for_beats(3000 if self.quick else 6400)
        shards = []
        for name, ppm, seed in (("ppm_plus", 100.0, 51), ("ppm_minus", -100.0, 52)):
            link = use_case_link("16qam", WORST_CD_PS_NM, OFFSET_HZ, 22.0, clock_ppm=ppm)
            settings = {"lock_beats": FIXED_LOCK_BEATS, "duty_percent": 87}
            shards.append(Shard(name, [Case(name, link, superframes, seed, settings)]))
        return shards

    def check(self, shards):
        for shard in shards:
            case = shard.cases[0]
            folder = self.folder / case.name
            notes = read_notes(folder)
            matched, problems, record, meta = design_superframes(folder, self.symbols)
            for problem in problems:
                self.fail("%s: %s" % (case.name, problem))
            worst = max((wrong for _, _, wrong, _ in matched), default=None)
            slips = last(notes, "tr_slip_count", 0) - last(notes, "tr_slip_count_at_lock", 0)
            played = last(notes, "beats_played")
            lock = last(notes, "lock_beat")
            counted = conservation(matched, record, self.symbols)
            figures = {"superframes_matched": len(matched), "worst_superframe_bit_errors": worst,
                       "tr_slips_after_lock": slips, "tr_slip_count": last(notes, "tr_slip_count"),
                       "tr_overflow_count": last(notes, "tr_overflow_count"),
                       "lock_beat": lock, "beats_played": played, "conservation": counted}
            for problem in toptest.latency_checks(folder, matched, record, meta, figures):
                self.fail("%s: %s" % (case.name, problem))
            if lock is None:
                self.fail("%s: no frame lock" % case.name)
            else:
                drift = abs(case.link.clock_ppm) * 1e-6 * 2 * self.symbols * (played - lock)
                figures["slips_expected"] = drift
                if abs(slips - drift) > 2 + 0.1 * drift:
                    self.fail("%s: %d timing slips after lock, about %.1f expected"
                              % (case.name, slips, drift))
            # Look for symbols that arrive one or two places early or late
            tx, _ = vectors.load_truth(folder)
            shifted = shifted_windows(matched, record, tx, meta, self.symbols)
            figures["shifted_windows"] = shifted
            for index, output, first, shift in shifted[:8]:
                self.fail("%s: output %d of superframe %d matches the stream shifted by %+d "
                          "symbols from data symbol %d, a lost or repeated symbol"
                          % (case.name, output, index, shift, first))
            if counted is None:
                self.fail("%s: no single lock holds the matched superframes" % case.name)
            elif counted["llr_symbols"] != counted["superframes_symbols"]:
                self.fail("%s: %d LLR symbols carry %d superframe symbols"
                          % (case.name, counted["llr_symbols"], counted["superframes_symbols"]))
            if figures["tr_overflow_count"]:
                self.fail("%s: TR_OVERFLOW_COUNT %d" % (case.name, figures["tr_overflow_count"]))
            say("%s: %d superframes in sequence, worst %s bit errors, %d timing slips after lock, "
                "%d shifted windows" % (case.name, len(matched), worst, slips, len(shifted)))
            self.figures[case.name] = figures


class UseCase6(Run):
    name = "uc6"
    criterion = ("carrier phase-noise bursts: every real slip (a change of carrier recovery's "
                 "quadrant offset between consecutive pilots) counted and corrected with at most "
                 "128 corrupted symbols, and no slip counted where none happened")
    step_rms = 0.3
    length = 16

    def bursts(self, first):
        # (superframe, symbol in superframe, quarter turns); one lands in a training word
        return ((first, 3000, 1), (first + 2, 20, -1), (first + 4, 4128, 2),
                (first + 6, 6001, 1), (first + 8, 1000, 0), (first + 10, 7000, -1))

    def shards(self):
        first = self.superframes_for_beats(FIXED_LOCK_BEATS)
        start = 3000
        bursts = tuple((superframe * SUPERFRAME + position - start, self.length,
                        quarters * math.pi / 2, self.step_rms)
                       for superframe, position, quarters in self.bursts(first))
        link = use_case_link("16qam", self.dispersion(), OFFSET_HZ, 22.0, start_symbol=start,
                             phase_bursts=bursts)
        return [Shard("bursts", [Case("bursts", link, first + 14, 61,
                                      {"lock_beats": FIXED_LOCK_BEATS}, carrier_log=True)])]

    def check(self, shards):
        case = shards[0].cases[0]
        folder = self.folder / case.name
        if not case_finished(folder):
            self.fail("%s: not simulated to its end" % case.name)
            return
        notes = read_notes(folder)
        matched, problems, record, meta = design_superframes(folder, self.symbols)
        for problem in problems:
            self.fail(problem)
        tx, _ = vectors.load_truth(folder)
        sent = toptest.transmitted_superframes(tx, meta)
        data = framing.symbol_kinds() == framing.KIND_DATA
        corrupted = {}
        for start, index, _, _ in matched:
            got = toptest.decoded_bits(record, start, self.symbols, 4)
            corrupted[index] = np.any(got != sent[:, index], axis=2) & data[None, :]

        # Slips by the truth, with each burst's share
        truth = slip_report(self, case, notes, matched, record, meta)
        for problem in truth.pop("problems"):
            self.fail(problem)
        first = self.superframes_for_beats(FIXED_LOCK_BEATS)
        per_burst = []
        window = np.zeros(2, dtype=int)
        for superframe, position, quarters in self.bursts(first):
            place = superframe * SUPERFRAME + position
            own = [slip for slip in truth["slips"]
                   if -PILOT_SPACING <= slip["superframe"] * SUPERFRAME + slip["symbol"] - place
                   < 2 * PILOT_SPACING]
            entry = {"superframe": superframe, "symbol": position, "quarter_turns": quarters,
                     "real_slips": sum(slip["size"] for slip in own),
                     "counted": sum(slip["size"] for slip in own
                                    if slip["count_cycle"] is not None),
                     "corrupted_per_slip": [slip["corrupted"] for slip in own]}
            if superframe in corrupted and superframe + 1 in corrupted:
                joined = np.concatenate((corrupted[superframe], corrupted[superframe + 1]), axis=1)
                count = joined[:, position:position + slip_truth.CORRUPTION_WINDOW].sum(axis=1)
                window += count
                entry["corrupted"] = count.tolist()
            else:
                self.fail("superframes %d and %d around a burst were not both received"
                          % (superframe, superframe + 1))
            per_burst.append(entry)
            say("uc6: burst of %+d quarter turns at symbol %d of superframe %d: %d real slips, "
                "%d of them counted, corrupted symbols per slip %s, %s in the burst's window"
                % (quarters, position, superframe, entry["real_slips"], entry["counted"],
                   entry["corrupted_per_slip"], entry.get("corrupted")))
        total = sum(wrong.sum(axis=1) for wrong in corrupted.values()) if corrupted else 0
        stray = int(np.max(total - window)) if corrupted else 0
        slips = last(notes, "fsync_slip_count")
        at_lock = last(notes, "fsync_slip_count_at_lock", 0)
        self.figures = {"bursts": per_burst, "stray_corrupted": stray, "slip_truth": truth,
                        "fsync_slip_count": slips, "fsync_slip_count_at_lock": at_lock,
                        "burst_symbols": self.length, "burst_step_rms_rad": self.step_rms}
        if slips is None:
            self.fail("the testbench noted no FSYNC_SLIP_COUNT")
        elif slips - at_lock != truth["counted_slips"]:
            self.fail("the noted count changes add up to %d, FSYNC_SLIP_COUNT rose by %d"
                      % (truth["counted_slips"], slips - at_lock))
        say("uc6: %d real slips, %d counted (%d of them real, %d invented), %d not counted, "
            "%d excursions between pilots, corrupted symbols per slip %s"
            % (truth["real_slips"], truth["counted_slips"], truth["counted_real"],
               truth["invented_slips"], len(truth["missed_slips"]),
               truth["between_pilot_excursions"],
               [slip["corrupted"] for slip in truth["slips"]]))
        if stray > 4 * max(1, len(corrupted)):
            self.fail("%d corrupted symbols away from the bursts" % stray)


class UseCase7(Run):
    name = "uc7"
    criterion = ("MON_INPUT_SNR within 0.3 dB and the scanned CD within 100 ps/nm of the "
                 "emulator, MON_SNR reported; "
                 "captures complete under random AXI4 backpressure with the LLR output "
                 "bit-identical to a chain without capture")
    monitor_points = (14.0, 17.0, 20.0)

    def shards(self):
        shards = []
        limit = 2500 if self.quick else 16000
        acquisition = self.superframes_for_beats(limit)
        length = 4 if self.quick else 10
        for name, sign, seed in (("monitor_plus", 1, 71), ("monitor_minus", -1, 72)):
            rng = np.random.default_rng(seed + 5000)
            cd = sign * round(float(rng.uniform(0, WORST_CD_PS_NM)))
            offset = sign * float(rng.uniform(0, OFFSET_HZ))
            schedule = ((0, 18.0),) + tuple((acquisition + number * length, snr)
                                            for number, snr in enumerate(self.monitor_points))
            start = int(rng.integers(0, SUPERFRAME))
            link = stepped(use_case_link("16qam", cd, offset, None), start, schedule)
            settings = {"cd_scan": 1, "lock_beats": limit}
            shards.append(Shard(name, [Case(name, link, acquisition + length * len(
                self.monitor_points), seed, settings, schedule, carrier_log=True)]))
        # Leave room for five captures of about 2,000 cycles each after a lock near beat 4,200
        superframes = self.superframes_for_beats(3000 if self.quick else 16384)
        link = use_case_link("16qam", WORST_CD_PS_NM, OFFSET_HZ, 20.0)
        shards.append(Shard("capture", [Case("capture", link, superframes, 73,
                                             {"lock_beats": FIXED_LOCK_BEATS, "capture_beats": 8})],
                            CAPTURE_TEST))
        return shards

    def check(self, shards):
        sys.path.insert(0, str(CAPTURE_TEST))
        import check as capture_check  # noqa: E402
        for shard in shards[:2]:
            case = shard.cases[0]
            folder = self.folder / case.name
            if not case_finished(folder):
                self.fail("%s: not simulated to its end" % case.name)
                continue
            notes = read_notes(folder)
            matched, problems, record, meta = design_superframes(folder, self.symbols)
            for problem in problems:
                self.fail("%s: %s" % (case.name, problem))
            seq_cd = last(notes, "seq_cd")
            figures = {"cd_ps_nm": case.link.cd_ps_nm, "seq_cd": None}
            if seq_cd is None:
                self.fail("%s: no frame lock, so no CD reading" % case.name)
            else:
                seq_cd = seq_cd - (1 << 16) if seq_cd >= 1 << 15 else seq_cd
                figures["seq_cd"] = seq_cd
                if abs(seq_cd - case.link.cd_ps_nm) > CD_ACCURACY_PS_NM:
                    self.fail("%s: SEQ_CD %d ps/nm against %d" % (case.name, seq_cd,
                                                                  case.link.cd_ps_nm))
            readings = mon_snr_by_segment(notes, matched, record, case.schedule)

            # Characterize the carrier slips, which no criterion of this run covers
            try:
                figures["slip_truth"] = slip_report(self, case, notes, matched, record, meta)
                figures["slip_truth"].pop("problems")
            except (OSError, ValueError) as error:
                figures["slip_truth"] = {"error": str(error)}
                say("%s: slip truth could not be formed: %s" % (case.name, error))

            inputs = input_snr_by_segment(notes, case.schedule, case.link.start_symbol,
                                          self.symbols)
            figures["snr"] = []
            for number, (_, snr) in enumerate(case.schedule):
                if number == 0:
                    continue
                reading = readings[number]
                estimate = reading - PILOT_GAIN_DB[case.link.mode] if reading is not None else None
                figures["snr"].append({"snr_db": snr, "mon_snr_db": reading,
                                       "es_n0_db": estimate, "input_snr_db": inputs[number]})
                say("%s: emulator %.1f dB, MON_INPUT_SNR %s, MON_SNR %s, Es/N0 %s" % (
                    case.name, snr, "%.2f dB" % inputs[number] if inputs[number] is not None
                    else "none", "%.2f dB" % reading if reading is not None else "none",
                    "%.2f dB" % estimate if estimate is not None else "none"))
                if inputs[number] is None:
                    self.fail("%s: no MON_INPUT_SNR reading at %.1f dB" % (case.name, snr))
                elif abs(inputs[number] - snr) > SNR_ACCURACY_DB:
                    self.fail("%s: MON_INPUT_SNR %.2f dB at %.1f dB" % (case.name, inputs[number],
                                                                       snr))
            self.figures[case.name] = figures

        # Capture beside the chain without capture
        folder = self.folder / "capture"
        log = folder.parent / "capture_sim" / "sim.log"
        text = log.read_text(errors="replace") if log.exists() else ""
        if not reached_end(text):
            self.fail("capture: not simulated to its end")
            return
        if "TEST PASSED" not in text:
            self.fail("capture: the testbench reports failures, see its log")
        matched, problems, record, meta = design_superframes(folder, self.symbols)
        for problem in problems:
            self.fail("capture: %s" % problem)
        for problem in capture_check.capture_checks(folder, matched, record, meta):
            self.fail("capture: %s" % problem)
        notes = read_notes(folder)
        self.figures["capture"] = {"captures": last(notes, "captures"),
                                   "superframes_matched": len(matched)}


RUNS = {run.name: run for run in (UseCase1, UseCase2, UseCase3, UseCase4, UseCase5, UseCase6,
                                   UseCase7)}


def commit():
    """The last commit that changed rtl/, and whether rtl/ has changes since."""
    last_rtl = subprocess.run(["git", "-C", str(ROOT), "log", "-1", "--format=%h", "--abbrev=12",
                               "--", "rtl"], capture_output=True, text=True).stdout.strip()
    dirty = subprocess.run(["git", "-C", str(ROOT), "status", "--porcelain", "--", "rtl"],
                           capture_output=True, text=True).stdout.strip()
    return last_rtl + ("-modified" if dirty else "")


def head():
    return subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--short=12", "HEAD"],
                          capture_output=True, text=True).stdout.strip()


def simulated_on(run, shards):
    """RTL and tree commits that each simulated part of a run was built from."""
    found = {}
    for shard in shards:
        stamp = run.folder / (shard.name + "_sim") / "commit.txt"
        if shard.testbench == CAPTURE_TEST:
            stamp = run.folder / "capture_sim" / "commit.txt"
        if stamp.exists():
            found[shard.name] = stamp.read_text().split()
    return found


def execute(run, shard, options):
    """Generate, simulate and, where asked, leave the case folders for the checks."""
    start = time.time()
    folders = [run.folder / case.name for case in shard.cases]
    beats = 0
    for case, folder in zip(shard.cases, folders):
        if options.reuse_files and reusable(case, folder, run.symbols) is not None:
            say("%s/%s: reusing the files of %d superframes" % (run.name, case.name,
                                                                 case.superframes))
        else:
            say("%s/%s: generating %d superframes" % (run.name, case.name, case.superframes))
        beats += generate(case, folder, run.symbols, options.reuse_files)
    if options.generate_only:
        say("%s/%s: files written in %.0f s" % (run.name, shard.name, time.time() - start))
        return
    stamp = run.folder / (("capture" if shard.testbench == CAPTURE_TEST else shard.name) + "_sim")
    stamp.mkdir(parents=True, exist_ok=True)
    (stamp / "commit.txt").write_text("%s %s\n" % (commit(), head()))
    for part in shard.parts:
        (run.folder / (part + "_sim")).mkdir(parents=True, exist_ok=True)
        (run.folder / (part + "_sim") / "commit.txt").write_text("%s %s\n" % (commit(), head()))
    cycles = int(beats * 100 / min(case.settings.get("duty_percent", 100)
                                    for case in shard.cases)) + 20000 * len(shard.cases)
    if shard.testbench == CAPTURE_TEST:
        # The capture testbench reads its data folder directly
        folder = folders[0]
        toptest.write_settings(folder, dict(
            (line.split()[0], int(line.split()[1]))
            for line in (folder / "settings.txt").read_text().splitlines()) | {
                "watchdog_cycles": 2 * cycles + 200000})
        sim_folder = run.folder / "capture_sim"
        sim_folder.mkdir(parents=True, exist_ok=True)
        say("%s/%s: simulating %d beats beside a chain without capture" % (
            run.name, shard.name, beats))
        code, finished, text = run_simulator(CAPTURE_TEST, run.symbols, folder,
                                             shard.cases[0].seed, sim_folder / "sim.log",
                                             "capture", [folder / "notes.txt"])
    else:
        say("%s/%s: simulating %d cases, %d beats" % (run.name, shard.name, len(folders), beats))
        # Log carrier recovery's output for the slip truth where a case asks for it
        logged = any(case.carrier_log for case in shard.cases)
        shard_info = {"folders": folders, "settings": {"carrier_log": int(logged)},
                      "testbench": shard.testbench, "seed": shard.cases[0].seed}
        code, finished, text = simulate(shard_info, run.folder / (shard.name + "_sim"),
                                        run.symbols, cycles)
    if not finished:
        tail = " | ".join(text.strip().splitlines()[-3:])
        raise RuntimeError("simulation of %s did not finish (exit %d): %s" % (shard.name, code,
                                                                                tail))
    say("%s/%s: simulated in %.0f s" % (run.name, shard.name, time.time() - start))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "perf"))
    parser.add_argument("--runs", nargs="*", default=None, help="use cases to run, all by default")
    parser.add_argument("--jobs", type=int, default=3, help="simulations at once")
    parser.add_argument("--symbols-per-beat", type=int, default=128)
    parser.add_argument("--quick", action="store_true",
                        help="short files and few seeds, to try the runs; every run then fails "
                             "its count")
    parser.add_argument("--limit", type=int, default=None,
                        help="run at most this many seeds of uc3 and SOPs of uc4, which then "
                             "fail their counts")
    parser.add_argument("--shards", nargs="*", default=None,
                        help="simulate only these parts of the runs (such as uc1_plus or "
                             "seed_33) and check each run with the others' earlier results")
    parser.add_argument("--merge", action="store_true",
                        help="play the chosen parts of each run in one simulation, in order")
    parser.add_argument("--check-only", action="store_true",
                        help="check the folders of an earlier run without simulating")
    parser.add_argument("--generate-only", action="store_true",
                        help="write the sample files of the chosen parts without simulating")
    parser.add_argument("--reuse-files", action="store_true",
                        help="keep the sample files that an earlier call wrote for exactly the "
                             "same case instead of writing them again")
    options = parser.parse_args()
    names = options.runs or list(RUNS)
    unknown = [name for name in names if name not in RUNS]
    if unknown:
        sys.exit("perf: unknown runs %s, known %s" % (" ".join(unknown), " ".join(RUNS)))
    build = pathlib.Path(options.build).resolve()
    options.build = str(build)
    build.mkdir(parents=True, exist_ok=True)
    runs = [RUNS[name](options) for name in names]
    rtl = commit()
    say("%d runs at P = %d on RTL commit %s, %d simulations at a time"
        % (len(runs), options.symbols_per_beat, rtl, options.jobs))

    # Simulate every shard, and check each run once its last shard is done
    plan = {run.name: run.shards() for run in runs}
    summary = {"symbols_per_beat": options.symbols_per_beat, "rtl_commit": rtl,
               "quick": options.quick, "target_ber": TARGET_BER, "runs": {}}
    path = build / "perf_results.json"
    if options.check_only:
        for run in runs:
            check_run(run, plan[run.name], [], summary, path)
    else:
        chosen = {run.name: [shard for shard in plan[run.name]
                             if options.shards is None or shard.name in options.shards]
                  for run in runs}
        if options.merge:
            for name, shards in chosen.items():
                if len(shards) > 1 and all(shard.testbench == PERF_TEST for shard in shards):
                    chosen[name] = [Shard("+".join(shard.name for shard in shards),
                                          [case for shard in shards for case in shard.cases],
                                          parts=tuple(shard.name for shard in shards))]
        errors = {run.name: [] for run in runs}
        remaining = {run.name: len(chosen[run.name]) for run in runs}
        with concurrent.futures.ThreadPoolExecutor(options.jobs) as pool:
            jobs = {pool.submit(execute, run, shard, options): (run, shard)
                    for run in runs for shard in chosen[run.name]}
            for job in concurrent.futures.as_completed(jobs):
                run, shard = jobs[job]
                try:
                    job.result()
                except Exception as error:  # noqa: BLE001
                    errors[run.name].append("%s: %s" % (shard.name, error))
                    say("%s/%s: could not complete: %s" % (run.name, shard.name, error))
                remaining[run.name] -= 1
                if not remaining[run.name] and not options.generate_only:
                    check_run(run, plan[run.name], errors[run.name], summary, path)
        if options.generate_only:
            failed = [error for run in runs for error in errors[run.name]]
            say("files written for %d parts, %d failed" % (
                sum(len(shards) for shards in chosen.values()), len(failed)))
            sys.exit(1 if failed else 0)
    for name, entry in summary["runs"].items():
        say("%s %s" % (entry["verdict"], name))
    say("summary in %s" % path)
    sys.exit(0 if all(summary["runs"][run.name]["verdict"] == "PASS" for run in runs) else 1)


def assertion_errors(run, shards):
    """Assertion errors in the simulator logs of a run's parts, merged parts included."""
    names = {shard.name for shard in shards}
    found = []
    for log in sorted(run.folder.glob("*_sim/sim.log")):
        parts = set(log.parent.name[:-len("_sim")].split("+"))
        if not parts & (names | {"capture"}):
            continue
        lines = log.read_text(errors="replace").splitlines() + [""]
        found += ["%s: %s (%s)" % (log.parent.name, line[len("ERROR: "):].split(": ", 1)[-1],
                                   following.strip().split("  ")[0])
                  for line, following in zip(lines, lines[1:]) if line.startswith("ERROR:")]
    return found


def check_run(run, shards, errors, summary, path):
    """Check one run against its criterion and add it to the summary file."""
    start = time.time()
    complete = not errors
    for error in errors:
        run.fail("could not complete: %s" % error)
    asserted = assertion_errors(run, shards)
    for error in asserted[:8]:
        run.fail("assertion: %s" % error)
    if len(asserted) > 8:
        run.fail("%d more assertion errors" % (len(asserted) - 8))
    if complete:
        try:
            run.check(shards)
        except Exception as error:  # noqa: BLE001
            complete = False
            run.fail("check could not complete: %s: %s" % (type(error).__name__, error))
    verdict = "PASS" if complete and not run.failures else "FAIL"
    entry = {"criterion": run.criterion, "verdict": verdict, "complete": complete,
             "failures": run.failures, "figures": run.figures,
             "simulated_on": simulated_on(run, shards)}
    summary["runs"][run.name] = entry
    run.folder.mkdir(parents=True, exist_ok=True)
    (run.folder / "result.json").write_text(json.dumps(entry, indent=1, default=float))
    say("%s: %s (%s), checked in %.0f s" % (run.name, verdict, run.criterion,
                                             time.time() - start))

    # Keep the runs of earlier calls on the same commit
    previous = json.loads(path.read_text()) if path.exists() else {}
    merged = dict(summary)
    if previous.get("rtl_commit") == summary["rtl_commit"] and \
            previous.get("quick") == summary["quick"]:
        merged["runs"] = dict(previous.get("runs", {}), **summary["runs"])
    path.write_text(json.dumps(merged, indent=1, default=float))


if __name__ == "__main__":
    main()
