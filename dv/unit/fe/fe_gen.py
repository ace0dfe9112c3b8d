"""Stimulus and expected values for the front-end tests."""

import argparse
import os

import numpy as np

import fe_model as model


def fractional_taps(delay, rng=None):
    """Windowed-sinc fractional delay around tap 3, in the 8-fractional-bit tap format."""
    index = np.arange(model.TAPS)
    taps = np.sinc(index - delay) * np.hamming(model.TAPS + 2)[1:-1]
    taps /= taps.sum()
    return np.round(taps * 256).astype(np.int64)


def hybrid(rng, samples, beats, phase_deg, amplitude, level):
    """I and Q of one polarization after an imbalanced hybrid."""
    count = samples * beats
    signal_i = rng.normal(0, level, count)
    signal_q = rng.normal(0, level, count)
    phase = np.radians(phase_deg)
    q_out = amplitude * (np.cos(phase) * signal_q + np.sin(phase) * signal_i)
    return signal_i.reshape(beats, samples), q_out.reshape(beats, samples)


def quantize(values):
    return np.clip(np.round(values), -128, 127).astype(np.int64)


class Scenario:
    def __init__(self, samples):
        self.samples = samples
        self.cycles = []
        self.configs = [model.default_config()]

    def beat(self, x, valid=True, reset=False, clear=False, config=None):
        self.cycles.append({"valid": valid, "x": x, "reset": reset, "clear": clear,
                            "config": config})

    def idle(self, count=1, reset=False, clear=False):
        for _ in range(count):
            self.beat(np.zeros((model.LANES, self.samples), dtype=np.int64), valid=False,
                      reset=reset, clear=clear)


def below_rail(values):
    """Round and keep off the rails, so that every beat updates the orthogonalizer."""
    return np.clip(np.round(values), -126, 126).astype(np.int64)


def saturate(scenario, rng, samples):
    """Drive every clamp of the front end to both of its limits."""
    taps = np.zeros((model.LANES, model.TAPS), dtype=np.int64)
    taps[:, 3:5] = 256
    loud = model.default_config()
    loud["dc_leak_shift"] = 2
    loud["gain"] = np.full(model.LANES, 1023)
    loud["skew_tap"] = taps
    scenario.configs[0] = loud

    # Spike away from a large offset, so that the gain and the skew filter clip
    base = np.array([-100, 100, 100, -100])[:, None]
    spike = np.array([126, -127, -127, 126])[:, None]
    for _ in range(300):
        spikes = rng.random((model.LANES, samples)) < 0.2
        wander = rng.integers(-20, 21, (model.LANES, samples))
        scenario.beat(np.where(spikes, spike, base + wander))

    plain = dict(model.default_config(), dc_enable=0)
    off = dict(plain, gsop_enable=0)
    zero = np.zeros(samples)

    # Run the X state up with no Q, and the Y state down with a faint I
    for number in range(200):
        x_i = rng.normal(0, 30, samples)
        y_i = np.where(np.arange(samples) % 2 == 0, 4, -4)
        y_q = rng.normal(0, 100, samples)
        scenario.beat(below_rail(np.stack([x_i, zero, y_i, y_q])))
        if number == 0:
            scenario.cycles[-1]["config"] = plain

    # Restart, then correlate Q with I at twice its level to run the cross terms out
    for number in range(200):
        i = rng.normal(0, 20, samples)
        scenario.beat(below_rail(np.stack([i, 2 * i, i, -2 * i])))
        if number in (0, 1):
            scenario.cycles[-1]["config"] = off if number == 0 else plain

    # Follow faint beats at the power floor with a loud one, whose steps then reach the limit
    # Only a gain of 4 lets a raw step of a pass 24 bits once R is at least 4S, hence the
    # last two rounds.
    alternate = np.where(np.arange(samples) % 2 == 0, 1, -1)
    boosted = dict(plain, gain=np.full(model.LANES, 1023))
    for config, faint, x_i, x_q, y_i, y_q in (
            (plain, 4, 120, zero, 120, -120 * alternate),
            (plain, 4, 120, 120 * alternate, 40, zero),
            (plain, 4, 120, -120 * alternate, 40, 126 * alternate),
            (plain, 4, 120, zero, 120, 120 * alternate),
            (boosted, 1, 120, zero, 120, zero),
            (boosted, 1, 1, 120 * alternate, 1, -120 * alternate)):
        scenario.beat(below_rail(np.stack([faint * alternate, zero, faint * alternate, zero])))
        scenario.cycles[-1]["config"] = off
        for number in range(12):
            scenario.beat(below_rail(np.stack([faint * alternate, zero, faint * alternate, zero])))
            if number == 0:
                scenario.cycles[-1]["config"] = config
        scenario.beat(below_rail(np.stack([x_i * alternate, x_q, y_i * alternate, y_q])))
        for _ in range(30):
            i = rng.normal(0, 20, samples)
            q = rng.normal(0, 20, samples)
            scenario.beat(below_rail(np.stack([i, q, q, i])))


def build(name, rng, samples):
    scenario = Scenario(samples)
    noise = lambda level: rng.normal(0, level, (model.LANES, samples))

    if name == "fe_dc":
        offset = np.array([20.0, -15.0, 7.3, -30.0])[:, None]
        config = model.default_config()
        config["dc_leak_shift"] = 2
        scenario.configs[0] = config
        for number in range(400):
            scenario.beat(quantize(noise(20) + offset))
            if number == 200:
                off = dict(config, dc_enable=0)
                scenario.cycles[-1]["config"] = off
            if number == 260:
                slow = dict(config, dc_leak_shift=5)
                scenario.cycles[-1]["config"] = slow
            if rng.random() < 0.1:
                scenario.idle()
    elif name == "fe_gain_skew":
        config = model.default_config()
        config["dc_enable"] = 0
        config["gain"] = np.array([256, 300, 180, 512])
        config["skew_tap"] = np.stack([fractional_taps(d) for d in (3.0, 3.3, 2.6, 3.5)])
        scenario.configs[0] = config
        other = dict(config)
        other["gain"] = np.array([700, 128, 1023, 256])
        other["skew_tap"] = rng.integers(-512, 512, (model.LANES, model.TAPS))
        retuned = dict(other, gain=np.array([400, 256, 600, 333]))
        for number in range(300):
            scenario.beat(quantize(noise(35)))
            if number == 150:
                scenario.cycles[-1]["config"] = other
            # Tagged commit, taking effect at the beat numbered 260
            if number == 240:
                scenario.cycles[-1]["tagged"] = (retuned, 260)
            if rng.random() < 0.2:
                scenario.idle(int(rng.integers(1, 4)))
    elif name == "fe_gsop":
        beats = 1000
        x_i, x_q = hybrid(rng, samples, beats, 15.0, 0.75, 28)
        y_i, y_q = hybrid(rng, samples, beats, -10.0, 1.25, 24)
        config = model.default_config()
        config["dc_enable"] = 0
        scenario.configs[0] = dict(config, gsop_enable=0)
        for number in range(beats):
            x = quantize(np.stack([x_i[number], x_q[number], y_i[number], y_q[number]]))
            scenario.beat(x)
            if number == 40:
                scenario.cycles[-1]["config"] = config
            if rng.random() < 0.05:
                scenario.idle()
    elif name == "fe_clip":
        config = model.default_config()
        config["dc_leak_shift"] = 1
        scenario.configs[0] = config
        x_i, x_q = hybrid(rng, samples, 2600, 12.0, 0.8, 25)
        for number in range(2600):
            x = quantize(np.stack([x_i[number], x_q[number], x_i[number], x_q[number]])
                         + np.array([10, -5, 0, 0])[:, None])
            x[0] = np.where(np.arange(samples) % 2 == 0, 127, -128)
            if number % 7 == 3:
                x[2, int(rng.integers(samples))] = -128
            if number < 100 or 1200 < number < 1400:
                x[0] = quantize(noise(20))[0]
            scenario.beat(x, clear=(number == 300))
    elif name == "fe_reset":
        config = model.default_config()
        config["dc_leak_shift"] = 2
        scenario.configs[0] = config
        x_i, x_q = hybrid(rng, samples, 900, 20.0, 0.7, 25)
        for number in range(900):
            x = quantize(np.stack([x_i[number], x_q[number], x_i[number], x_q[number]])
                         + np.array([12, -6, 3, 9])[:, None])
            if number % 11 == 0:
                x[1, 0] = 127
            reset = number in (150, 151, 152, 300, 450)
            scenario.beat(x, reset=reset, clear=(number == 200))
            if number == 301:
                scenario.cycles[-1]["config"] = dict(config, dc_leak_shift=3, gsop_enable=1)
            if rng.random() < 0.1:
                scenario.idle(reset=(number == 400))
    elif name == "fe_saturate":
        saturate(scenario, rng, samples)
    else:
        raise SystemExit(f"unknown scenario {name}")
    return scenario


def run(name, out, seed, symbols_per_beat):
    samples = 2 * symbols_per_beat
    rng = np.random.default_rng(seed)
    scenario = build(name, rng, samples)
    print(f"{name}: {len(scenario.cycles)} cycles, S = {samples}")

    front = model.FrontEnd(samples)
    config = scenario.configs[0]
    commits = []
    clip_checks = []
    waiting = None
    for number, cycle in enumerate(scenario.cycles):
        if cycle["config"] is not None:
            config = cycle["config"]
            commits.append((-1, config))
        if waiting is not None and cycle["valid"] and not cycle["reset"] \
                and front.in_beat == waiting[1]:
            config = waiting[0]
            waiting = None
        front.step(cycle["valid"], cycle["x"], cycle["reset"], cycle["clear"], config)
        if cycle.get("tagged") is not None:
            waiting = cycle["tagged"]
            commits.append((waiting[1], waiting[0]))
        if number % 17 == 0 or number == len(scenario.cycles) - 1:
            clip_checks.append((number + 1, front.clip.copy()))
    clip_checks = [c for c in clip_checks if c[0] < len(scenario.cycles)]

    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "cfg.txt"), "w") as handle:
        for tag, entry in [(-1, scenario.configs[0])] + commits:
            fields = [tag, entry["dc_enable"], entry["dc_leak_shift"], *entry["gain"],
                      *np.asarray(entry["skew_tap"]).reshape(-1), entry["gsop_enable"]]
            handle.write(" ".join(str(int(v)) for v in fields) + "\n")
    with open(os.path.join(out, "stim.txt"), "w") as handle:
        handle.write(f"{len(scenario.cycles)}\n")
        for cycle in scenario.cycles:
            commit = 1 if cycle["config"] is not None else 0
            commit = 2 if cycle.get("tagged") is not None else commit
            head = [int(cycle["valid"]), int(cycle["reset"]), int(cycle["clear"]), commit]
            handle.write(" ".join(str(v) for v in head + list(cycle["x"].reshape(-1))) + "\n")
    outputs = [o for o in front.outputs if o[0] < len(scenario.cycles)]
    with open(os.path.join(out, "expect_out.txt"), "w") as handle:
        for when, tag, values in outputs:
            handle.write(f"{when} {tag} " + " ".join(str(int(v)) for v in values.reshape(-1)) + "\n")
    powers = [p for p in front.powers if p[0] < len(scenario.cycles)]
    with open(os.path.join(out, "expect_power.txt"), "w") as handle:
        for when, power in powers:
            handle.write(f"{when} {power}\n")
    with open(os.path.join(out, "expect_clip.txt"), "w") as handle:
        for when, counts in clip_checks:
            handle.write(f"{when} " + " ".join(str(int(v)) for v in counts) + "\n")
    print(f"{name}: {len(outputs)} output beats, {len(powers)} power pulses, "
          f"{len(clip_checks)} counter checks expected")
    return front, outputs


def self_check(name, front, outputs):
    """Checks of the model against the behaviour the specification asks for."""
    last = np.stack([values for _, _, values in outputs[-300:]])
    if name == "fe_dc":
        dc = last[-60:].mean(axis=(0, 2))
        print(f"{name}: output DC of the last beats {dc.reshape(-1)} (input offsets 40, -30, 15, -60)")
        assert np.all(np.abs(dc) < 4.0), "DC not removed"
    if name == "fe_gsop":
        for pol in range(2):
            i_out = last[:, pol, :, 0].astype(float).reshape(-1)
            q_out = last[:, pol, :, 1].astype(float).reshape(-1)
            correlation = np.mean(i_out * q_out) / np.mean(i_out * i_out)
            ratio = np.mean(q_out * q_out) / np.mean(i_out * i_out)
            print(f"{name}: pol {pol} residual correlation {correlation:.4f}, "
                  f"power ratio {ratio:.4f}")
            assert abs(correlation) < 0.03 and abs(ratio - 1) < 0.05, "no convergence"
    if name == "fe_clip":
        assert front.clip[0] == 65535, front.clip
        print(f"{name}: final clip counts {front.clip}")
    if name == "fe_saturate":
        for limit in ("gain", "skew filter", "output I", "output Q", "a", "b", "a step",
                      "b step"):
            for side in ("high", "low"):
                print(f"{name}: {limit} {side} {front.saturations[f'{limit} {side}']} times")
                assert front.saturations[f"{limit} {side}"], f"{limit} never reaches its {side} limit"
        for state in ("a", "b"):
            for sign in ("positive", "negative"):
                key = f"{state} step {sign}, past 24 bits"
                print(f"{name}: {key} {front.saturations[key]} times")
                assert front.saturations[key], f"no {key}"


def main(name):
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    args = parser.parse_args()
    front, outputs = run(name, args.out, args.seed, args.symbols_per_beat)
    self_check(name, front, outputs)
