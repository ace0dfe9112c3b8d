#!/usr/bin/env python3
"""Reference model on the sample file of one performance case"""

import argparse
import json
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "perf"))

import reference  # noqa: E402
import snr_split  # noqa: E402
import vectors  # noqa: E402

SUPERFRAME = 8192


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", help="case folder of make perf, holding adc.hex and run.json")
    parser.add_argument("--cd-ps-nm", type=float, default=None,
                        help="dispersion of the model in place of the emulator's, such as the "
                             "design's SEQ_CD")
    parser.add_argument("--skip-beats", type=int, default=0,
                        help="ADC beats dropped before the model starts, such as the design's CD "
                             "scan, so that both chains lock at about the same beat")
    args = parser.parse_args()
    folder = pathlib.Path(args.folder)
    meta = json.loads((folder / "run.json").read_text())
    settings = dict(line.split() for line in (folder / "settings.txt").read_text().splitlines())
    symbols = meta["symbols_per_beat"]
    samples = 2 * symbols
    cd = meta["cd_ps_nm"] if args.cd_ps_nm is None else args.cd_ps_nm
    print("replay: %s, P = %d, %.0f ps/nm in the model against %.0f in the emulator, %d beats "
          "skipped" % (folder.name, symbols, cd, meta["cd_ps_nm"], args.skip_beats), flush=True)

    # Run the chain with the probe of the SNR split on every beat
    adc = vectors.read_adc(folder / "adc.hex", samples)[:, args.skip_beats * samples:]
    chain = reference.Chain(symbols, cd, meta["mode"], fe_gain=int(settings.get("fe_gain", 256)),
                            cma_threshold=5200 if meta["mode"] == "16qam" else 4096)
    probe = snr_split.Probe(chain)
    beats = adc.shape[1] // samples
    for beat in range(beats):
        chain.process(adc[:, beat * samples:(beat + 1) * samples])
        if beat % 1000 == 999:
            print("replay: %d of %d beats, %d superframes out, %d slips corrected"
                  % (beat + 1, beats, len(chain.superframes), chain.frame.slips), flush=True)
    print("replay: steps %s, %d slips corrected, %d timing slips"
          % (chain.steps, chain.frame.slips, chain.timing.slips), flush=True)
    lock = sum(beats for _, beats in chain.steps) + args.skip_beats
    print("replay: frame lock at ADC beat %d" % lock, flush=True)

    # Take the median pilot figure of each level over the superframes that leave after its
    # settling, placing a superframe by the ADC beat at which it leaves the model
    schedule = meta.get("schedule") or [[0, meta["snr_db"]]]
    beats_per_superframe = SUPERFRAME // symbols
    start = meta.get("start_symbol", 0) // symbols + args.skip_beats
    for number, (first, snr) in enumerate(schedule):
        final = schedule[number + 1][0] if number + 1 < len(schedule) else None
        low = (first + snr_split.SETTLE_SUPERFRAMES + 1) * beats_per_superframe - start
        high = final * beats_per_superframe - start if final is not None else beats + 1
        values = [snr_split.estimates(record)["design"] for record in probe.records
                  if low <= record["beat"] - beats_per_superframe < high]
        if values:
            print("replay: %.1f dB, Es/N0 from the model's pilot estimate %.2f dB over %d "
                  "superframes" % (snr, float(np.median(values)), len(values)), flush=True)
        else:
            print("replay: %.1f dB, no superframe" % snr, flush=True)


if __name__ == "__main__":
    main()
