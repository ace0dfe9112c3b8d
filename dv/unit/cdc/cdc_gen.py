"""Stimulus and expected values for the dispersion compensator tests."""

import argparse
import os

import numpy as np

import cdc_model as model

DEFAULT_WAVELENGTH_PM = 50000
DEFAULT_RATE_MHZ = 128000
LEVEL = 90
CENTRE_BLOCKS_LOG2 = 5

# Tolerances in sixteenths of an LSB. The transforms round every stage, so the
# output may differ from the floating-point model by about one LSB of the
# 10-bit output, and the band-edge bins by a few LSB of the 14-bit spectrum.
TOLERANCE_OUT = 40
TOLERANCE_EDGE = 160


def rrc_signal(rng, count, cd_ps_nm, wavelength_pm, rate_mhz, level=LEVEL, offset_hz=0.0):
    """Dual-polarization QPSK at two samples per symbol, RRC shaped, after fibre CD.

    Returns the quantized received samples and the noiseless reference after a
    matched filter and ideal compensation, both (2, count), with the carrier
    offset applied to both.
    """
    symbols = (rng.choice([-1, 1], (2, count // 2)) + 1j * rng.choice([-1, 1], (2, count // 2)))
    upsampled = np.zeros((2, count), dtype=complex)
    upsampled[:, ::2] = symbols
    frequency = np.fft.fftfreq(count)
    shape = np.array([model.rrc(2 * f) for f in frequency])
    wavelength = (model.WAVELENGTH_BASE_PM + wavelength_pm) * 1e-12
    hertz = frequency * rate_mhz * 1e6
    fibre = np.exp(-1j * np.pi * cd_ps_nm * 1e-3 * wavelength ** 2 * hertz ** 2
                   / model.SPEED_OF_LIGHT)
    spectrum = np.fft.fft(upsampled, axis=1) * shape
    transmitted = np.fft.ifft(spectrum, axis=1)
    scale = level / np.sqrt(np.mean(np.abs(transmitted) ** 2))
    received = np.fft.ifft(spectrum * fibre, axis=1) * scale
    reference = np.fft.ifft(spectrum * shape, axis=1) * scale
    carrier = np.exp(2j * np.pi * offset_hz / (rate_mhz * 1e6) * np.arange(count))
    received = received * carrier
    reference = reference * carrier
    quantized = (np.clip(np.round(received.real), -512, 511)
                 + 1j * np.clip(np.round(received.imag), -512, 511))
    return quantized, reference


class Scenario:
    def __init__(self, samples):
        self.samples = samples
        self.cycles = []
        self.configs = [(DEFAULT_WAVELENGTH_PM, DEFAULT_RATE_MHZ, 0)]
        self.cd = 0
        self.freq = 0
        self.track = 0
        self.stream = []

    def cycle(self, valid, samples=None, reset=False, config=None, strobe=None):
        if samples is None:
            samples = np.zeros((2, self.samples), dtype=complex)
        tau, slip = strobe if strobe is not None else (0, model.SLIP_NONE)
        self.cycles.append({"valid": valid, "x": samples, "reset": reset, "config": config,
                            "cd": self.cd, "strobe": strobe is not None, "tau": tau,
                            "slip": slip, "freq": self.freq, "track": self.track})


def build(name, rng, symbols_per_beat):
    samples = 2 * symbols_per_beat
    scenario = Scenario(samples)
    references = []

    def segment(cd, beats, bubbles=0.0, strobes=None, offset_hz=0.0):
        signal, reference = rrc_signal(rng, beats * samples, cd, DEFAULT_WAVELENGTH_PM,
                                       DEFAULT_RATE_MHZ, offset_hz=offset_hz)
        references.append((cd, len(scenario.cycles), signal, reference))
        for beat in range(beats):
            strobe = strobes(beat) if strobes else None
            scenario.cycle(True, signal[:, beat * samples:(beat + 1) * samples], strobe=strobe)
            if rng.random() < bubbles:
                scenario.cycle(False)

    if name == "cdc_cd":
        # The first regeneration after reset also computes the optical scale
        for _ in range(240):
            scenario.cycle(False)
        # The overlap holds about 300 ps/nm per 16 symbols per beat
        reach = 300 * symbols_per_beat // 16
        for cd in (150, -reach, reach, 0):
            scenario.cd = cd
            for _ in range(80):
                scenario.cycle(False)
            segment(cd, 60, bubbles=0.1)
    elif name == "cdc_change":
        scenario.cd = 100
        for _ in range(200):
            scenario.cycle(False)
        segment(100, 40)
        # Change in mid-traffic, then an optical setting change by commit
        scenario.cd = 250
        segment(250, 60)
        scenario.cycles[-30]["config"] = (52000, 120000, 0)
        segment(250, 160)
        scenario.cd = -120
        segment(-120, 40, bubbles=0.3)
    elif name == "cdc_tau":
        scenario.cd = -200
        for _ in range(200):
            scenario.cycle(False)

        def strobes(beat):
            if rng.random() < 0.3:
                return (int(rng.integers(-1024, 1025)), model.SLIP_NONE)
            return None
        segment(-200, 150, bubbles=0.2, strobes=strobes)
    elif name == "cdc_slip":
        scenario.cd = 80
        for _ in range(200):
            scenario.cycle(False)
        state = {"tau": 200}

        def strobes(beat):
            if beat % 9 == 4:
                slip = model.SLIP_ADVANCE if state["tau"] > 0 else model.SLIP_RETARD
                state["tau"] += -1024 if slip == model.SLIP_ADVANCE else 1024
                return (state["tau"], slip)
            if beat % 9 == 0:
                state["tau"] += int(rng.integers(-150, 151))
                state["tau"] = int(np.clip(state["tau"], -1000, 1000))
                return (state["tau"], model.SLIP_NONE)
            return None
        segment(80, 150, bubbles=0.15, strobes=strobes)
    elif name == "cdc_centre":
        # Frequency per symbol of the FOE, 2^24 to a turn, at 64 GBd
        def freq(offset_hz):
            return int(round(offset_hz / (DEFAULT_RATE_MHZ * 1e6 / 2) * 2 ** 24))
        scenario.cd = 150
        scenario.track = 1
        for _ in range(200):
            scenario.cycle(False)
        # Centring off, so the frequency is ignored
        scenario.freq = freq(2.5e9)
        segment(150, 40, offset_hz=2.5e9)
        # Centring on, at both signs of the offset and with bubbles
        scenario.cycles[-1]["config"] = (DEFAULT_WAVELENGTH_PM, DEFAULT_RATE_MHZ, 1)
        segment(150, 60, offset_hz=2.5e9, bubbles=0.2)
        scenario.freq = freq(-2.5e9)
        segment(150, 60, offset_hz=-2.5e9)
        # Centred band with centring on, then either side of the move limits
        scenario.freq = 0
        segment(150, 40)
        bin_step = 2 ** 23 // symbols_per_beat
        for fraction in (0.7, 0.8, 0.3, 0.2, -0.7, -0.8):
            scenario.freq = int(fraction * bin_step)
            segment(150, 8)
        # Hold the centre while the handover is off
        scenario.freq = freq(2.5e9)
        scenario.track = 0
        segment(150, 12)
        scenario.track = 1
        # Beyond the shifter's range the shift holds at its limit
        for limit in (freq(9e9), freq(-9e9), freq(-30e9)):
            scenario.freq = limit
            segment(150, 12)
        # A reset in traffic centres the table again
        scenario.freq = freq(-2.5e9)
        segment(150, 30, offset_hz=-2.5e9)
        scenario.cycles[-12]["reset"] = True
        segment(150, 30, offset_hz=-2.5e9, bubbles=0.1)
        # Change the frequency with every beat
        def wander(beat):
            scenario.freq = freq(float(rng.uniform(-3e9, 3e9)))
        segment(150, 40, offset_hz=2.5e9, strobes=wander)
    elif name == "cdc_reset":
        scenario.cd = 120
        for _ in range(200):
            scenario.cycle(False)
        segment(120, 30, strobes=lambda beat: (300, model.SLIP_NONE) if beat == 3 else None)
        scenario.cycles[-10]["reset"] = True
        scenario.cycles[-9]["reset"] = True
        scenario.cd = -80
        segment(-80, 30)
        for _ in range(200):
            scenario.cycle(False)
        segment(-80, 40, strobes=lambda beat: (
            (-400, model.SLIP_RETARD) if beat == 5 else None))
        scenario.cycles[-20]["reset"] = True
        segment(-80, 30)
    else:
        raise SystemExit(f"unknown scenario {name}")
    for _ in range(60):
        scenario.cycle(False)
    return scenario, references


def sixteenths(values):
    return np.round(np.asarray(values) * 16).astype(np.int64)


def run(name, out, seed, symbols_per_beat):
    rng = np.random.default_rng(seed)
    scenario, references = build(name, rng, symbols_per_beat)
    samples = 2 * symbols_per_beat
    print(f"{name}: {len(scenario.cycles)} cycles, N = {2 * samples}")

    compensator = model.Compensator(symbols_per_beat)
    config = scenario.configs[0]
    active = (0, 0, 0)
    commits = []
    tag = 0
    tags = {}
    for number, cycle in enumerate(scenario.cycles):
        if cycle["valid"]:
            tag = (tag + 1) & 0xFFFF
            tags[number] = tag
        compensator.step(cycle["valid"], cycle["x"], cycle["reset"], cycle["cd"], active[0],
                         active[1], cycle["strobe"], cycle["tau"], cycle["slip"],
                         centre=active[2], freq=cycle["freq"], track=cycle["track"])
        # Committed settings reach the engine from the next cycle
        if cycle["config"] is not None:
            config = cycle["config"]
            commits.append(config)
        active = config

    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "cfg.txt"), "w") as handle:
        for entry in [scenario.configs[0]] + commits:
            handle.write(" ".join(str(v) for v in entry) + f" {CENTRE_BLOCKS_LOG2}\n")
    with open(os.path.join(out, "stim.txt"), "w") as handle:
        handle.write(f"{len(scenario.cycles)} {TOLERANCE_OUT} {TOLERANCE_EDGE}\n")
        for cycle in scenario.cycles:
            head = [int(cycle["valid"]), int(cycle["reset"]), int(cycle["config"] is not None),
                    cycle["cd"], int(cycle["strobe"]), cycle["tau"], cycle["slip"], cycle["freq"],
                    cycle["track"]]
            pairs = np.stack([cycle["x"].real, cycle["x"].imag], axis=-1).astype(np.int64)
            handle.write(" ".join(str(v) for v in head + list(pairs.reshape(-1))) + "\n")
    outputs = [o for o in compensator.outputs if o[0] < len(scenario.cycles)]
    with open(os.path.join(out, "expect_out.txt"), "w") as handle:
        for when, taken, slip, values in outputs:
            pairs = np.stack([values.real, values.imag], axis=-1)
            handle.write(f"{when} {tags[taken]} {slip} "
                         + " ".join(str(v) for v in sixteenths(pairs).reshape(-1)) + "\n")
    edges = [e for e in compensator.edges if e[0] < len(scenario.cycles)]
    with open(os.path.join(out, "expect_edge.txt"), "w") as handle:
        for when, low, high in edges:
            pairs = np.stack([np.stack([low, high]).real, np.stack([low, high]).imag], axis=-1)
            handle.write(f"{when} " + " ".join(str(v) for v in sixteenths(pairs).reshape(-1))
                         + "\n")
    with open(os.path.join(out, "expect_status.txt"), "w") as handle:
        for when, busy, cd_active, centre in compensator.status:
            handle.write(f"{when} {int(busy)} {cd_active} {centre}\n")
    with open(os.path.join(out, "expect_bank.txt"), "w") as handle:
        for when, phase in compensator.banks:
            handle.write(f"{when} " + " ".join(str(int(v)) for v in phase) + "\n")
    beats = {number: tags[number] for number in tags}
    np.save(os.path.join(out, "beats.npy"), np.array(sorted(beats.items())))
    for index, (cd, start, signal, reference) in enumerate(references):
        np.save(os.path.join(out, f"reference_{index}.npy"), reference)
        np.save(os.path.join(out, f"signal_{index}.npy"), signal)
    with open(os.path.join(out, "segments.txt"), "w") as handle:
        for index, (cd, start, signal, _) in enumerate(references):
            first = tags[next(n for n in range(start, len(scenario.cycles)) if n in tags)]
            handle.write(f"{index} {cd} {first} {signal.shape[1] // samples}\n")
    print(f"{name}: {len(outputs)} output blocks and {len(edges)} band edges expected")


def main(name):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    run(name, args.out, args.seed, args.symbols_per_beat)
