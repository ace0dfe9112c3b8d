#!/usr/bin/env python3
"""SNR after each unit of the reference model on one performance case"""

import argparse
import json
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import reference  # noqa: E402
import vectors  # noqa: E402

TAPS = reference.Equalizer.TAPS
CENTRE = TAPS // 2


def say(text):
    print("unit_snr: " + text, flush=True)


def db(value):
    return 10 * np.log10(value)


def block_snr(received, points, block):
    """SNR of received against points with one complex gain per block."""
    length = len(received) // block * block
    received = received[:length].reshape(-1, block)
    points = points[:length].reshape(-1, block)
    gain = np.sum(received * points.conj(), axis=1) / np.sum(np.abs(points) ** 2, axis=1)
    error = received - gain[:, None] * points
    return db(np.mean(np.abs(gain[:, None] * points) ** 2) / np.mean(np.abs(error) ** 2))


def quadrant_turned(received, points, block=64):
    """received with each block turned by the quarter turn that best matches points."""
    length = len(received) // block * block
    blocks = received[:length].reshape(-1, block)
    match = np.sum(blocks * points[:length].reshape(-1, block).conj(), axis=1)
    turns = np.round(np.angle(match) / (np.pi / 2))
    return (blocks * np.exp(-0.5j * np.pi * turns)[:, None]).ravel(), points[:length]


def shifted(array, by):
    """array moved by taps along its last axis, zero filled."""
    out = np.zeros_like(array)
    if by > 0:
        out[..., by:] = array[..., :-by]
    elif by < 0:
        out[..., :by] = array[..., -by:]
    else:
        out[...] = array
    return out


def centroid(taps):
    """Energy centroid of one output's taps over both inputs, in taps."""
    energy = np.sum(np.abs(taps) ** 2, axis=0)
    return float(np.sum(np.arange(TAPS) * energy) / energy.sum())


class Recorder:
    """Taps the chain for the equalizer's input and output and carrier recovery's output, and
    treats the gradients in flight as asked when the equalizer re-centres its taps."""

    def __init__(self, chain, in_flight="keep"):
        self.chain = chain
        self.in_flight = in_flight
        self.inputs = []
        self.outputs = []
        self.corrected = []
        self.equalizer_process = chain.equalizer.process
        self.carrier_process = chain.carrier.process
        self.recentre = chain.equalizer.recentre
        chain.equalizer.process = self.equalizer
        chain.carrier.process = self.carrier
        chain.equalizer.recentre = self.moved

    def equalizer(self, beat):
        self.inputs.append(beat.copy())
        out = self.equalizer_process(beat)
        self.outputs.append(out.copy())
        return out

    def carrier(self, beat):
        out = self.carrier_process(beat)
        if out is not None:
            self.corrected.append(out.copy())
        return out

    def moved(self):
        equalizer = self.chain.equalizer
        places = [centroid(equalizer.taps[output]) for output in range(2)]
        shifts = self.recentre()

        # Move or drop the gradients in flight as asked
        for output, (place, shift) in enumerate(zip(places, shifts)):
            say("output %d: centroid at tap %.2f, taps moved by %d symbols, gradients in "
                "flight %s" % (output, place, shift, self.in_flight))
            for gradient in equalizer.pending:
                if self.in_flight == "move":
                    gradient[output] = shifted(gradient[output], 2 * shift)
                elif self.in_flight == "drop":
                    gradient[output] = 0
        return shifts


def align(corrected, points, first, length=8192):
    """Transmitted polarization and symbol delay of each output, by correlation."""
    found = []
    for output in range(2):
        segment = corrected[output, first:first + length]
        best = None
        for pol in range(2):
            size = 1 << int(np.ceil(np.log2(points.shape[1] + length)))
            correlation = np.abs(np.fft.ifft(np.fft.fft(points[pol], size)
                                             * np.conj(np.fft.fft(segment, size))))
            position = int(np.argmax(correlation[:points.shape[1]]))
            if best is None or correlation[position] > best[0]:
                best = (correlation[position], pol, position - first)
        found.append(best[1:])
    return found


def best_linear(inputs, points, phase, first, last, delay, span):
    """SNR of the best span-tap 2x2 T/2 filter on the equalizer input turned by the emulator's
    carrier, fitted on the first half of the symbols and judged on the second, over offsets of
    the carrier's sample."""
    symbols = np.arange(first, last)
    target = points[symbols + delay]
    half = len(symbols) // 2
    rows = (2 * symbols - 6)[:, None] + np.arange(-(span // 2), span // 2 + 1)[None, :]
    best = None
    for offset in range(-4, 5):
        sample = np.clip(np.arange(inputs.shape[1]) + 2 * delay + 6 + offset, 0, len(phase) - 1)
        turned = inputs * np.exp(-1j * phase[sample])[None, :]
        matrix = np.concatenate((turned[0][rows], turned[1][rows]), axis=1)
        weights = np.linalg.lstsq(matrix[:half], target[:half], rcond=None)[0]
        error = matrix[half:] @ weights - target[half:]
        snr = db(np.mean(np.abs(target[half:]) ** 2) / np.mean(np.abs(error) ** 2))
        best = snr if best is None else max(best, snr)
    return best


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", help="case folder of make perf, holding adc.hex, tx.npz, "
                                       "run.json and settings.txt")
    parser.add_argument("--cd-ps-nm", type=float, default=None,
                        help="dispersion of the model in place of the emulator's")
    parser.add_argument("--skip-beats", type=int, default=0, help="ADC beats dropped first")
    parser.add_argument("--beats", type=int, default=5200, help="ADC beats run")
    parser.add_argument("--settle-beats", type=int, default=1500,
                        help="beats after frame lock left out of the figures")
    parser.add_argument("--rde", action="store_true", help="track 16QAM by RDE")
    parser.add_argument("--mu-qam-shift", type=int, default=10)
    parser.add_argument("--mu-cma-shift", type=int, default=8)
    parser.add_argument("--cma-beats", type=int, default=0,
                        help="least beats of the CMA step before its exit test")
    parser.add_argument("--recentre", action="store_true",
                        help="move each output's taps to their centroid by whole symbols when "
                             "the CMA step ends (Equalizer.recentre)")
    parser.add_argument("--in-flight", choices=("move", "drop", "keep"), default="keep",
                        help="what the re-centring does with the gradients in flight")
    parser.add_argument("--best-linear", action="store_true",
                        help="also fit the best 15-tap and 31-tap filters (slow)")
    args = parser.parse_args()
    folder = pathlib.Path(args.folder)
    meta = json.loads((folder / "run.json").read_text())
    settings = dict(line.split() for line in (folder / "settings.txt").read_text().splitlines())
    symbols = meta["symbols_per_beat"]
    samples = 2 * symbols
    cd = meta["cd_ps_nm"] if args.cd_ps_nm is None else args.cd_ps_nm
    say("%s, P = %d, %.0f ps/nm against %.0f, ADC beats %d to %d"
        % (folder.name, symbols, cd, meta["cd_ps_nm"], args.skip_beats,
           args.skip_beats + args.beats))

    # Run the chain on the chosen ADC beats
    adc = vectors.read_adc(folder / "adc.hex", samples)
    adc = adc[:, args.skip_beats * samples:(args.skip_beats + args.beats) * samples]
    truth = np.load(folder / "tx.npz")
    points = truth["points"]
    phase = truth["carrier_phase"]
    threshold = 5200 if meta["mode"] == "16qam" else 4096
    chain = reference.Chain(symbols, cd, meta["mode"], fe_gain=int(settings.get("fe_gain", 256)),
                            cma_threshold=threshold, rde_enable=args.rde,
                            recentre_enable=args.recentre)
    chain.equalizer.qam_mu = 2.0 ** -args.mu_qam_shift
    chain.equalizer.mu = 2.0 ** -args.mu_cma_shift
    recorder = Recorder(chain, args.in_flight)
    if args.cma_beats:
        exit_test = chain.sequence

        def held_sequence():
            held = chain.step == "cma" and chain.step_beats < args.cma_beats
            chain.cma_threshold = 0 if held else threshold
            exit_test()
        chain.sequence = held_sequence
    lock = None
    for beat in range(adc.shape[1] // samples):
        chain.process(adc[:, beat * samples:(beat + 1) * samples])
        if lock is None and chain.frame.lock is not None:
            lock = beat
        if beat % 1000 == 999:
            say("%d beats, step %s" % (beat + 1, chain.step))
    say("steps %s, frame lock at ADC beat %s, centre %s bins, %d slips corrected, %d timing slips"
        % (chain.steps, None if lock is None else lock + args.skip_beats,
           chain.centring.centre if chain.centring else None, chain.frame.slips,
           chain.timing.slips))
    if lock is None:
        raise SystemExit("unit_snr: no frame lock, so no figure")

    # Line the outputs up with the transmitted symbols
    inputs = np.concatenate(recorder.inputs, axis=1)
    outputs = np.concatenate(recorder.outputs, axis=1)
    corrected = np.concatenate(recorder.corrected, axis=1)
    first = (lock + args.settle_beats) * symbols
    last = corrected.shape[1] - symbols
    if last - first < 64 * symbols:
        raise SystemExit("unit_snr: fewer than 64 beats after the settling, so no figure")
    found = align(corrected, points, first)
    say("symbols %d to %d of the stream, outputs from polarizations %s, delays %s"
        % (first, last, [pol for pol, _ in found], [delay for _, delay in found]))

    # Report each output
    for output, (pol, delay) in enumerate(found):
        index = np.arange(first, last)
        sent = points[pol, index + delay]
        equalized = outputs[output, first:last] * np.exp(-1j * phase[2 * (index + delay)])
        turned, kept = quadrant_turned(corrected[output, first:last], sent)
        taps = chain.equalizer.taps[output]
        energy = np.sum(np.abs(taps) ** 2, axis=0)
        line = ("output %d: chd_mimo %.2f dB (carrier from the emulator), chd_cpr %.2f dB, "
                "taps' centroid %.2f, edge taps %.2f and %.2f of the largest"
                % (output, block_snr(equalized, sent, 512), block_snr(turned, kept, 2048),
                   centroid(taps), energy[0] / energy.max(), energy[-1] / energy.max()))
        if args.best_linear:
            line += ", best 15 taps %.2f dB, best 31 taps %.2f dB" % (
                best_linear(inputs, points[pol], phase, first, last, delay, 15),
                best_linear(inputs, points[pol], phase, first, last, delay, 31))
        say(line)


if __name__ == "__main__":
    main()
