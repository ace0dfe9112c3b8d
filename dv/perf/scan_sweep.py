#!/usr/bin/env python3
"""Centre search and CD scan sweep of the model on use case 3"""

import argparse
import copy
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import channel  # noqa: E402
import reference  # noqa: E402

SNR_DB = 13.71
WORST_CD_PS_NM = 2400.0
OFFSET_HZ = 2.5e9
SCAN_BEATS = 14000

# Blocks that pass between two decisions of the centre search while its power pipeline drains
GAP_BLOCKS = 12

# Grids as (coarse step, fine span), the sequencer's first
GRIDS = ((200, 100), (100, 80))


def cold_link(seed):
    """The link of use case 3's cold acquisition of a seed, as the performance runner draws it."""
    rng = np.random.default_rng(seed + 5000)
    cd = round(float(rng.uniform(-WORST_CD_PS_NM, WORST_CD_PS_NM)))
    offset = float(rng.uniform(-OFFSET_HZ, OFFSET_HZ))
    return channel.Channel(mode="16qam", cd_ps_nm=cd, dgd_ps=50.0, pdl_db=1.5, sop="random",
                           freq_offset_hz=offset, linewidth_hz=500e3, snr_db=SNR_DB,
                           adc_rms=32.0)


def search(lanes, symbols_per_beat):
    """Centre, beats and front end after the model's centre search from the first beat."""
    samples = 2 * symbols_per_beat
    front_end = reference.FrontEnd(samples, gain=(512,) * 4)
    rule = reference.BandCentring(samples)
    previous = np.zeros((2, samples))
    skip = 0
    beat = 0
    while not rule.done:
        block = front_end.process(lanes[:, beat * samples:(beat + 1) * samples])
        beat += 1
        spectrum = np.fft.fft(np.concatenate((previous, block), axis=1), axis=1)
        previous = block
        if skip:
            skip -= 1
            continue
        decisions = len(rule.path)
        rule.block(spectrum)
        if len(rule.path) != decisions:
            skip = GAP_BLOCKS
    return rule.centre, beat, front_end


def scan(lanes, first, front_end, symbols_per_beat, centre, coarse, span):
    """Scanned dispersion and beats of the model's CD scan from beat first of lanes."""
    samples = 2 * symbols_per_beat
    model = reference.CdScan(samples, coarse=coarse, span=span)
    beat = first
    while not model.done:
        model.dispersion.centre = centre
        model.process(front_end.process(lanes[:, beat * samples:(beat + 1) * samples]))
        beat += 1
    return model.best, model.beats


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--symbols-per-beat", type=int, default=128)
    parser.add_argument("--seeds", type=int, default=10)
    args = parser.parse_args()
    symbols = args.symbols_per_beat
    errors = {grid: [] for grid in GRIDS}
    beats = {grid: [] for grid in GRIDS}
    offsets = []
    searches = []
    for seed in range(31, 31 + args.seeds):
        link = cold_link(seed)
        bins = link.freq_offset_hz * 4 * symbols / (2 * link.symbol_rate)
        adc, _ = channel.build(link, -(-SCAN_BEATS * symbols // 8192), seed)

        # Search the centre, then scan from where the search stopped
        centre, first, front_end = search(adc, symbols)
        offsets.append(abs(centre - bins))
        searches.append(first)
        print("sweep: seed %d, %d ps/nm, carrier at %+.2f bins, centre %d after %d beats" % (
            seed, link.cd_ps_nm, bins, centre, first), flush=True)
        for coarse, span in GRIDS:
            best, used = scan(adc, first, copy.deepcopy(front_end), symbols, centre, coarse,
                              span)
            errors[(coarse, span)].append(best - link.cd_ps_nm)
            beats[(coarse, span)].append(used)
            print("sweep: seed %d, coarse step %d, fine span %d, scanned %d ps/nm (%+d), %d beats"
                  % (seed, coarse, span, best, best - link.cd_ps_nm, used), flush=True)
    print("sweep: P = %d, %d searches, centre at most %.2f bins from the carrier, at most %d "
          "beats" % (symbols, len(searches), max(offsets), max(searches)))
    for grid in GRIDS:
        print("sweep: P = %d, coarse step %d, fine span %d, %d scans, error at most %d ps/nm, "
              "%d beats" % (symbols, grid[0], grid[1], len(errors[grid]),
                            max(abs(error) for error in errors[grid]), max(beats[grid])))


if __name__ == "__main__":
    main()
