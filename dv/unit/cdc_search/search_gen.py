"""Stimulus of the band centre search tests."""

import argparse
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import reference  # noqa: E402

BLOCKS_LOG2 = 5
SNR_DB = 6.3
DUTY = 0.87
WARM_BEATS = 8
GAP_BEATS = 40
SETTLE_DECISIONS = 6

# Take the product's dispersion at every size, since the search reads the spectrum before the
# dispersion is compensated
CD_PS_NM = 2400.0

# Carrier offset of each search, in order
CASES = {
    "cdc_search_minus": (-2.5e9,),
    "cdc_search_zero": (0.0,),
    "cdc_search_plus": (2.5e9,),
    "cdc_search_return": (2.5e9, -2.5e9),
}


def options(argv, check=False):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    if not check:
        parser.add_argument("--seed", type=int, default=1)
    return parser.parse_args(argv)


def carrier_bins(offset_hz, symbols_per_beat, symbol_rate):
    return offset_hz * 4 * symbols_per_beat / (2 * symbol_rate)


def search_beats(offset_hz, symbols_per_beat):
    """Beats for the walk to the carrier and four steps more, then six settling decisions."""
    steps = abs(carrier_bins(offset_hz, symbols_per_beat, 64e9)) + 4
    settle = reference.BandCentring(2 * symbols_per_beat, BLOCKS_LOG2).settle_blocks()
    return int((steps * (2 ** BLOCKS_LOG2 + 16) + SETTLE_DECISIONS * (settle + 16)) / DUTY)


def segment(offset_hz, beats, symbols_per_beat, seed):
    """Receiver samples of one link, (beats, 2, S) complex, as chd_fe hands them on."""
    samples = 2 * symbols_per_beat
    link = channel.Channel(mode="qpsk", sop="random", cd_ps_nm=CD_PS_NM,
                           dgd_ps=50.0, pdl_db=1.5, snr_db=SNR_DB, freq_offset_hz=offset_hz)
    superframes = beats * samples // (2 * 8192) + 1
    adc, _ = channel.build(link, superframes, seed)
    lanes = 2 * adc[:, :beats * samples].astype(np.int64)
    field = np.stack([lanes[0] + 1j * lanes[1], lanes[2] + 1j * lanes[3]])
    print("gen: %.2f GHz, %d beats, %s" % (offset_hz / 1e9, beats,
                                           link.to_json().replace("\n", "")), flush=True)
    return field.reshape(2, beats, samples).transpose(1, 0, 2), link


def main(name):
    args = options(sys.argv[1:])
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    samples = 2 * args.symbols_per_beat
    rows = []
    beats = []
    runs = []

    def cycle(valid, search, beat):
        rows.append((valid, search, beat))
        if valid:
            beats.append(beat)

    quiet = np.zeros((2, samples), dtype=complex)
    for index, offset in enumerate(CASES[name]):
        count = WARM_BEATS + search_beats(offset, args.symbols_per_beat)
        field, link = segment(offset, count, args.symbols_per_beat, args.seed + index)
        runs.append({"offset_hz": offset, "symbol_rate": link.symbol_rate,
                     "bins": carrier_bins(offset, args.symbols_per_beat, link.symbol_rate)})

        # Lose the signal between two searches, with the search off
        if index > 0:
            for _ in range(GAP_BEATS):
                noise = rng.normal(size=(2, samples)) + 1j * rng.normal(size=(2, samples))
                cycle(1, 0, np.round(2 * noise))
        for beat in range(count):
            while rng.random() > DUTY:
                cycle(0, int(beat >= WARM_BEATS), quiet)
            cycle(1, int(beat >= WARM_BEATS), field[beat])

    with open(out / "stim.txt", "w") as handle:
        handle.write("%d %d\n" % (len(rows), BLOCKS_LOG2))
        for valid, search, beat in rows:
            pairs = np.stack([beat.real, beat.imag], axis=-1).astype(np.int64).reshape(-1)
            handle.write("%d %d %s\n" % (valid, search, " ".join(map(str, pairs))))
    np.save(out / "beats.npy", np.array(beats))
    meta = {"name": name, "seed": args.seed, "symbols_per_beat": args.symbols_per_beat,
            "blocks_log2": BLOCKS_LOG2, "snr_db": SNR_DB, "runs": runs,
            "cd_ps_nm": CD_PS_NM}
    (out / "run.json").write_text(json.dumps(meta, indent=1))
    print("gen: %d cycles, %d beats, searches at %s bins"
          % (len(rows), len(beats), ", ".join("%.2f" % run["bins"] for run in runs)), flush=True)
