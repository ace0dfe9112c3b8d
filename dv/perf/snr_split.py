#!/usr/bin/env python3
"""Split of the pilot SNR gap on use case 7's channel in the reference model"""

import argparse
import concurrent.futures
import dataclasses
import json
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import channel  # noqa: E402
import framing  # noqa: E402
import reference  # noqa: E402

SUPERFRAME = framing.SUPERFRAME
PILOT_GAIN_DB = 10 * math.log10(18 / 10)
CORNER = 768.0
ROLL_OFF_SIGNAL = 1 - channel.ROLL_OFF / 4
ACQUISITION_SNR_DB = 18.0
SETTLE_SUPERFRAMES = 2

# Channels of the split, each use case 7's link with some impairments taken out
VARIANTS = {
    "full": {},
    "no_pdl": {"pdl_db": 0.0},
    "no_pdl_dgd": {"pdl_db": 0.0, "dgd_ps": 0.0},
    "no_pdl_dgd_pn": {"pdl_db": 0.0, "dgd_ps": 0.0, "linewidth_hz": 0.0},
    "clean": {"pdl_db": 0.0, "dgd_ps": 0.0, "linewidth_hz": 0.0, "cd_ps_nm": 0.0,
              "freq_offset_hz": 0.0},
}


def say(text):
    print("split: " + text, flush=True)


def monitor_link(seed, sign):
    """Use case 7's link of one seed, drawn as dv/perf/run_perf.py draws it."""
    rng = np.random.default_rng(seed + 5000)
    cd = sign * round(float(rng.uniform(0, 2400.0)))
    offset = sign * float(rng.uniform(0, 2.5e9))
    start = int(rng.integers(0, SUPERFRAME))
    link = channel.Channel(mode="16qam", cd_ps_nm=cd, dgd_ps=50.0, pdl_db=1.5, sop="random",
                           freq_offset_hz=offset, linewidth_hz=500e3, adc_rms=32.0)
    return link, start


def noise_correlation(dispersion):
    """Noise correlation at T/2 lags -14 to 14 behind the matched filter, unity at lag 0."""
    power = np.roll(dispersion.magnitude, dispersion.centre) ** 2
    lags = np.arange(-14, 15)
    bins = dispersion.signed_bins
    correlation = np.array([np.sum(power * np.exp(2j * np.pi * bins * lag / dispersion.points))
                            for lag in lags])
    return correlation / correlation[14]


class Probe:
    """Taps the model chain for the equalizer's input power, the taps' noise gain and the
    pilots of every superframe."""

    def __init__(self, chain):
        self.chain = chain
        self.power = []
        self.gain = []
        self.records = []
        equalizer = chain.equalizer
        demapper = chain.demapper
        self.equalizer_process = equalizer.process
        self.demapper_process = demapper.process
        equalizer.process = self.equalizer
        demapper.process = self.demapper

    def equalizer(self, beat):
        self.power.append(float(np.mean(np.abs(beat) ** 2)))
        taps = self.chain.equalizer.taps
        correlation = noise_correlation(self.chain.dispersion)
        lag = np.arange(15)[:, None] - np.arange(15)[None, :]
        matrix = correlation[lag + 14]
        gain = [16 * float(np.real(sum(taps[out, pol] @ matrix @ taps[out, pol].conj()
                                       for pol in range(2)))) for out in range(2)]
        self.gain.append(gain)
        return self.equalizer_process(beat)

    def demapper(self, symbols, mask, known):
        pilots = ~mask
        received = symbols[:, pilots]
        points = known[:, pilots] * CORNER
        fixed = np.mean(np.abs(received - points) ** 2, axis=1) / 2

        # Fit a complex gain per output to its pilots
        fit = np.sum(received * points.conj(), axis=1) / np.sum(np.abs(points) ** 2, axis=1)
        fitted = np.mean(np.abs(received - fit[:, None] * points) ** 2, axis=1) / 2

        # Split the pilot error along and across the point
        direction = points / np.abs(points)
        error = (received - points) * direction.conj()
        radial = np.mean(error.real, axis=1)
        self.records.append({"fixed": fixed.tolist(), "fitted": fitted.tolist(),
                             "fit": np.abs(fit).tolist(), "radial_mean": radial.tolist(),
                             "radial": np.var(error.real, axis=1).tolist(),
                             "tangential": np.mean(error.imag ** 2, axis=1).tolist(),
                             "symbols": symbols,
                             "power": float(np.mean(self.power)) if self.power else None,
                             "gain": np.mean(self.gain, axis=0).tolist() if self.gain else None,
                             "beat": self.chain.beat})
        self.power = []
        self.gain = []
        return self.demapper_process(symbols, mask, known)


def db(value):
    return 10 * math.log10(value)


def estimates(record):
    """Es/N0 in dB by each estimator from one superframe's record."""
    fixed = float(np.mean(record["fixed"]))
    fitted = float(np.mean(record["fitted"]))
    amplitude = float(np.mean(np.square(record["fit"])))
    corner = math.sqrt(2) * CORNER + float(np.mean(record["radial_mean"]))
    radial = float(np.mean(record["radial"]))
    tangential = float(np.mean(record["tangential"]))
    share = 10 / 18
    result = {
        "design": db(CORNER ** 2 / fixed) - PILOT_GAIN_DB,
        "shape": db(share * corner ** 2 / (2 * radial + share * (tangential - radial))),
        "radial_only": db(corner ** 2 / 2 / radial) - PILOT_GAIN_DB,
        "tangential_only": db(corner ** 2 / 2 / tangential) - PILOT_GAIN_DB,
        "fitted": db(amplitude * CORNER ** 2 / fitted) - PILOT_GAIN_DB,
        "amplitude_db": db(amplitude),
    }

    # Refer the fitted noise to the equalizer input through the taps' noise gain
    if record["gain"] is not None:
        noise = 2 * fitted * 2 / sum(record["gain"])
        signal = record["power"] - noise
        result["input"] = db(signal / (ROLL_OFF_SIGNAL * noise)) if signal > 0 else None
        result["noise_gain_db"] = db(sum(record["gain"]) / 2)
    return result


def data_snr(received, points):
    """Es/N0 of every symbol of a superframe against the transmitted points, gain fitted."""
    fit = np.sum(received * points.conj(), axis=1) / np.sum(np.abs(points) ** 2, axis=1)
    noise = np.mean(np.abs(received - fit[:, None] * points) ** 2)
    return db(np.mean(np.abs(fit[:, None] * points) ** 2) / noise)


def run(task):
    """One model run of a variant and seed over the SNR schedule."""
    variant, seed, sign, symbols, points, acquisition, length, cd = task
    link, start = monitor_link(seed, sign)
    if cd is not None:
        link = dataclasses.replace(link, cd_ps_nm=math.copysign(cd, link.cd_ps_nm))
    link = dataclasses.replace(link, **VARIANTS[variant])
    schedule = [(0, ACQUISITION_SNR_DB)] + [(acquisition + number * length, snr)
                                            for number, snr in enumerate(points)]
    steps = tuple((max(0, first * SUPERFRAME - start), snr) for first, snr in schedule[1:])
    link = dataclasses.replace(link, snr_db=ACQUISITION_SNR_DB, snr_steps=steps,
                               start_symbol=start)
    superframes = acquisition + length * len(points)
    adc, tx = channel.build(link, superframes, seed)
    samples = 2 * symbols
    chain = reference.Chain(symbols, link.cd_ps_nm, "16qam", fe_gain=512, cma_threshold=5200)
    probe = Probe(chain)
    beats = adc.shape[1] // samples
    for beat in range(beats):
        chain.process(adc[:, beat * samples:(beat + 1) * samples])
    say("%s seed %d: %d superframes out, steps %s" % (variant, seed, len(chain.superframes),
                                                      chain.steps))

    # Number each output superframe by the transmitted one it matches
    sent = np.roll(tx["sent"], start, axis=1).reshape(2, superframes, SUPERFRAME, 4)
    sent_points = np.roll(tx["points"], start, axis=1).reshape(2, superframes, SUPERFRAME) * 256
    data = framing.symbol_kinds() == framing.KIND_DATA
    rows = []
    for (_, _, llr), record in zip(chain.superframes, probe.records):
        got = (llr.transpose(1, 0, 2) < 0).astype(np.int8)[:, data]
        rates = [np.mean(got != sent[:, index, data]) for index in range(superframes)]
        index = int(np.argmin(rates))
        if rates[index] > 0.25:
            continue
        segment = None
        for number in range(len(schedule) - 1, -1, -1):
            if index >= schedule[number][0]:
                if index >= schedule[number][0] + SETTLE_SUPERFRAMES:
                    segment = number
                break
        if segment:
            row = dict(estimates(record), snr_db=schedule[segment][1], ber=rates[index])
            row["data"] = data_snr(record["symbols"][:, data], sent_points[:, index, data])
            rows.append(row)
    return {"variant": variant, "seed": seed, "rows": rows, "slips": chain.frame.slips}


def summary(result, points):
    """Mean gap of each estimator to the emulator at each SNR point."""
    lines = []
    for snr in points:
        rows = [row for row in result["rows"] if row["snr_db"] == snr]
        if not rows:
            lines.append({"snr_db": snr, "superframes": 0})
            continue
        line = {"snr_db": snr, "superframes": len(rows)}
        for name in ("data", "design", "fitted", "shape", "input", "radial_only", "tangential_only",
                     "amplitude_db", "noise_gain_db"):
            values = [row[name] for row in rows if row.get(name) is not None]
            if values:
                offset = 0.0 if name.endswith("_db") else snr
                line[name] = float(np.mean(values)) - offset
        line["ber"] = float(np.mean([row["ber"] for row in rows]))
        lines.append(line)
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    parser.add_argument("--variants", default=",".join(VARIANTS))
    parser.add_argument("--seeds", default="71,72")
    parser.add_argument("--points", default="14,17,20")
    parser.add_argument("--acquisition", type=int, default=24)
    parser.add_argument("--length", type=int, default=6)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--cd-ps-nm", type=float, default=None,
                        help="dispersion in place of the drawn one, which P = 16 cannot hold")
    parser.add_argument("--out", default=None)
    parser.add_argument("--table", default=None, help="print the table of an earlier results file")
    args = parser.parse_args()
    points = [float(value) for value in args.points.split(",")]
    if args.table:
        main_table(args.table, points)
        return
    signs = {71: 1, 72: -1}
    tasks = [(variant, int(seed), signs.get(int(seed), 1), args.symbols_per_beat, points,
              args.acquisition, args.length, args.cd_ps_nm)
             for variant in args.variants.split(",") for seed in args.seeds.split(",")]
    results = []
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        for result in pool.map(run, tasks):
            result["summary"] = summary(result, points)
            results.append(result)
            for line in result["summary"]:
                say("%s seed %d at %.1f dB: %s" % (result["variant"], result["seed"],
                                                   line["snr_db"], ", ".join(
                                                       "%s %+.2f" % (key, value)
                                                       for key, value in line.items()
                                                       if key not in ("snr_db", "superframes",
                                                                      "ber"))))
    if args.out:
        pathlib.Path(args.out).write_text(json.dumps(results, indent=1))
    for line in split_table(results, points):
        say(line)


def figure(results, variant, seed, snr, name):
    """One figure of a variant, seed and point, or None."""
    for result in results:
        if result["variant"] == variant and result["seed"] == seed:
            for line in result["summary"]:
                if line["snr_db"] == snr and name in line:
                    return line[name]
    return None


def paired(results, snr, first, second, name="data", other=None):
    """Mean over the seeds that have both of first's figure less second's (other's name)."""
    seeds = sorted({result["seed"] for result in results})
    values = []
    for seed in seeds:
        high = figure(results, first, seed, snr, name)
        low = figure(results, second, seed, snr, other or name) if second else 0.0
        if high is not None and low is not None:
            values.append(high - low)
    return (float(np.mean(values)), len(values)) if values else (None, 0)


def split_table(results, points):
    """The gap of the design's estimate split into its parts, in dB, averaged over the seeds that
    have every figure of a column."""
    def text(value):
        value, seeds = value
        return "none" if value is None else "%+.2f (%d)" % (value, seeds)

    lines = ["point: MON_SNR model, pilot bias, chain loss, of it PDL, DGD, phase noise, rest, "
             "CD and offset, noise enhancement (seeds)"]
    for snr in points:
        columns = [paired(results, snr, "full", None, "design"),
                   paired(results, snr, "full", "full", "design", "data"),
                   paired(results, snr, "full", None),
                   paired(results, snr, "full", "no_pdl"),
                   paired(results, snr, "no_pdl", "no_pdl_dgd"),
                   paired(results, snr, "no_pdl_dgd", "no_pdl_dgd_pn"),
                   paired(results, snr, "no_pdl_dgd_pn", None),
                   paired(results, snr, "no_pdl_dgd_pn", "clean"),
                   paired(results, snr, "full", "full", "input", "fitted")]
        lines.append("%.1f dB: %s" % (snr, ", ".join(text(value) for value in columns)))
    return lines


def main_table(path, points):
    """Print the table of an earlier run's results file."""
    results = json.loads(pathlib.Path(path).read_text())
    for line in split_table(results, points):
        say(line)


if __name__ == "__main__":
    main()
