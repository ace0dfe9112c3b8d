# Stimulus of the timing recovery chain tests

import argparse
import json
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import vectors  # noqa: E402

SUPERFRAMES_AT_P16 = 10
HOLD_EDGES = 1024

# Link of each case, clock offset in ppm and SNR in dB
CASES = {
    "tr_chain_zero": dict(clock_ppm=0.0, snr_db=20.0, cd_ps_nm=0.0, freq_offset_hz=2.5e9,
                          dgd_ps=5.0),
    "tr_chain_cd": dict(clock_ppm=0.0, snr_db=10.0, cd_ps_nm=200.0, freq_offset_hz=-2.5e9,
                        dgd_ps=4.0),
    "tr_chain_cd_centre": dict(clock_ppm=0.0, snr_db=10.0, cd_ps_nm=200.0, freq_offset_hz=-2.5e9,
                               dgd_ps=4.0),
    "tr_chain_cd_centre_late": dict(clock_ppm=0.0, snr_db=10.0, cd_ps_nm=200.0,
                                    freq_offset_hz=-2.5e9, dgd_ps=4.0),
    "tr_chain_cd_centred": dict(clock_ppm=0.0, snr_db=10.0, cd_ps_nm=200.0, freq_offset_hz=0.0,
                                dgd_ps=4.0),
    "tr_chain_cd_slow": dict(clock_ppm=-100.0, snr_db=20.0, cd_ps_nm=200.0, freq_offset_hz=2.0e9,
                             dgd_ps=6.0),
    "tr_chain_short": dict(clock_ppm=100.0, snr_db=20.0, cd_ps_nm=0.0, freq_offset_hz=2.5e9,
                           dgd_ps=5.0),
    "tr_chain_fast": dict(clock_ppm=100.0, snr_db=20.0, cd_ps_nm=0.0, freq_offset_hz=1.0e9,
                          dgd_ps=5.0),
    "tr_chain_slow": dict(clock_ppm=-100.0, snr_db=10.0, cd_ps_nm=0.0, freq_offset_hz=-1.5e9,
                          dgd_ps=3.0),
}


def options(argv, check=False):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    if not check:
        parser.add_argument("--seed", type=int, default=1)
    return parser.parse_args(argv)


# Band edges of loop hold before the preload, where a case departs from HOLD_EDGES
SHORT_HOLDS = {"tr_chain_short": 32}

# Cases that hand the compensator the true carrier offset as chd_foe's frequency, and
# the band edge from which it is given. The late case gives it only after the timing
# loop has had time to lock, as the acquisition sequence does after its frequency step.
CENTRED_FROM_EDGE = {"tr_chain_cd_centre": 1, "tr_chain_cd_centre_late": 2600}

# Cases that search the band centre first, as the centring step does, and are not told
# the offset before the frequency above arrives
SEARCHED = ("tr_chain_cd", "tr_chain_cd_centre_late")
CENTRE_BLOCKS_LOG2 = 5


def superframes_for(symbols_per_beat):
    """About 5,000 beats at every size."""
    return SUPERFRAMES_AT_P16 * symbols_per_beat // 16


def settings_for(symbols_per_beat):
    return {
        "hold_edges": HOLD_EDGES,
        "duty_percent": 87,
        "kp_shift": 6,
        "ki_shift": 12,
        "metric_shift": 6,
        "fe_gain": 256,
        "preload": 1,
        "watchdog_cycles": int(superframes_for(symbols_per_beat) * 8192 / symbols_per_beat
                               * 100 / 87) + 4000,
    }


def main(name):
    args = options(sys.argv[1:])
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    link = channel.Channel(mode="qpsk", sop="random", **CASES[name])
    print("gen: %s at P = %d, %s" % (name, args.symbols_per_beat,
                                     link.to_json().replace("\n", "")), flush=True)
    adc, tx = channel.build(link, superframes_for(args.symbols_per_beat), args.seed)
    beats = vectors.write_adc(out / "adc.hex", adc, 2 * args.symbols_per_beat)
    settings = settings_for(args.symbols_per_beat)
    settings["hold_edges"] = SHORT_HOLDS.get(name, HOLD_EDGES)
    settings["cd_ps_nm"] = round(link.cd_ps_nm)
    # Frequency per symbol as chd_foe's NCO holds it, 2^24 to a turn
    centred = name in CENTRED_FROM_EDGE
    settings["centre_enable"] = int(centred or name in SEARCHED)
    settings["centre_blocks_log2"] = CENTRE_BLOCKS_LOG2
    settings["centre_search_edge"] = 1 if name in SEARCHED else 0
    settings["foe_freq"] = round(link.freq_offset_hz / link.symbol_rate * 2 ** 24) if centred else 0
    settings["foe_freq_edge"] = CENTRED_FROM_EDGE.get(name, 0)
    with open(out / "settings.txt", "w") as handle:
        for key, value in settings.items():
            handle.write("%s %d\n" % (key, value))
    meta = dict(json.loads(link.to_json()), name=name, beats=beats, seed=args.seed,
                symbols_per_beat=args.symbols_per_beat, **settings)
    (out / "run.json").write_text(json.dumps(meta, indent=1))
    print("gen: %d ADC beats of %d samples, clipped fraction %.2e"
          % (beats, 2 * args.symbols_per_beat, tx["clip_fraction"]), flush=True)
