# Front-end output after a silence against the front-end model

import json
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "model"))
sys.path.insert(0, str(ROOT / "unit" / "fe"))
import fe_model  # noqa: E402
import reference  # noqa: E402
import toptest  # noqa: E402
import vectors  # noqa: E402

SAMPLE_BITS = 10

# A window's Q/I power may stray this many standard deviations from 1
SIGMAS = 5.0

# Search this many beats either side of the beat played at capture_start
SEARCH_BEATS = 64


def decode_tap(image, samples):
    """Samples of chd_fe's packed output, (beats, 2, samples, 2) with I then Q."""
    beat_bytes = 2 * samples * 2 * SAMPLE_BITS // 8
    beats = []
    for start in range(0, len(image) - beat_bytes + 1, beat_bytes):
        vector = int.from_bytes(image[start:start + beat_bytes], "little")
        fields = [(vector >> (SAMPLE_BITS * index)) & 0x3FF for index in range(4 * samples)]
        beats.append(fields)
    values = np.array(beats, dtype=np.int64).reshape(-1, 2, samples, 2)[..., ::-1]
    return np.where(values >= 512, values - 1024, values)


def power_ratio(window):
    """Q/I power of each polarization of (beats, 2, samples, 2) samples."""
    window = window.astype(float)
    return (window[..., 1] ** 2).sum(axis=(0, 2)) / (window[..., 0] ** 2).sum(axis=(0, 2))


class TracedFrontEnd(fe_model.FrontEnd):
    """The front-end model, keeping each beat's orthogonalizer input and coefficient states."""

    def __init__(self, samples):
        super().__init__(samples)
        self.trace = []

    def gsop(self, filtered, enable, coef):
        self.trace.append((filtered.copy(), coef[0].copy(), coef[1].copy()))
        return super().gsop(filtered, enable, coef)


def run_front_end(adc, beat_cycles, samples, gains):
    """The front-end model on the beats in the cycles they were taken, as (outputs by beat,
    model)."""
    front = TracedFrontEnd(samples)
    config = fe_model.default_config()
    config["gain"] = np.array(gains, dtype=np.int64)
    taken = dict(zip(beat_cycles.tolist(), range(len(beat_cycles))))
    first = int(beat_cycles[0])
    for cycle in range(first, int(beat_cycles[-1]) + fe_model.OUTPUT_DELAY + 1):
        beat = taken.get(cycle)
        lanes = None if beat is None else adc[:, beat * samples:(beat + 1) * samples]
        front.step(beat is not None, lanes, config=config)
    return np.stack([values for _, _, values in front.outputs]), front


# Search this far either side of the least-squares a' and b'. A weak lane leaves its
# coefficient loosely bound by the rounded outputs, so b' gets the wider span.
FIT_SPAN_A = 8
FIT_SPAN_B = 64


def fit_coefficients(capture, filtered):
    """The values of a' that, with some b', give a captured beat's Q outputs from its
    orthogonalizer inputs, one array per polarization."""
    fitted = []
    for pol in range(2):
        in_phase = filtered[2 * pol]
        quadrature = filtered[2 * pol + 1]
        output = capture[pol, :, 1]
        inside = np.abs(2 * output + 1) < 1023
        design = np.stack([quadrature, in_phase], axis=1)[inside].astype(float)
        guess = np.rint(np.linalg.lstsq(design, 2048.0 * output[inside], rcond=None)[0])
        a_values = np.arange(int(guess[0]) - FIT_SPAN_A, int(guess[0]) + FIT_SPAN_A + 1)
        b_values = np.arange(int(guess[1]) - FIT_SPAN_B, int(guess[1]) + FIT_SPAN_B + 1)
        products = (a_values[:, None, None] * quadrature[None, None, :]
                    + b_values[None, :, None] * in_phase[None, None, :])
        outputs = np.clip(fe_model.round_shift(products, 11), -512, 511)
        fits = np.all(outputs == output[None, None, :], axis=2)
        fitted.append(a_values[np.any(fits, axis=1)])
    return fitted


def coefficient_checks(number, capture, model, start, failures):
    """Bound a' by the lower and upper bounds of a in every captured beat.

    A beat fails when no a' inside the bounds gives its Q outputs. A weak lane
    can leave several values that fit, and any one inside the bounds will do.
    """
    low, high = fe_model.A_LOW >> 10, (1 << 11) - 1
    fits = [fit_coefficients(capture[beat], model.trace[start + beat][0])
            for beat in range(len(capture))]
    for pol, name in enumerate("XY"):
        values = [fit[pol] for fit in fits]
        unfitted = sum(1 for found in values if not len(found))
        outside = sum(1 for found in values
                      if len(found) and not np.any((found >= low) & (found <= high)))
        if unfitted:
            failures.append("capture %d, output %s: no coefficient pair gives the Q outputs of "
                            "%d of %d beats" % (number, name, unfitted, len(values)))
        if outside:
            failures.append("capture %d, output %s: only an a' outside %d to %d gives the Q "
                            "outputs of %d beats" % (number, name, low, high, outside))
        found = np.concatenate(values)
        if len(found):
            print("check: capture %d, output %s, a' from %d to %d fits the captured beats"
                  % (number, name, found.min(), found.max()))


def report_trace(model, first, back):
    """Print the model's coefficient states through the silence and after the return."""
    a_states = np.array([a for _, a, _ in model.trace], dtype=float) / (1 << 20)
    b_states = np.array([b for _, _, b in model.trace], dtype=float) / (1 << 20)
    for label, beat in (("last beat before the silence", first - 1),
                        ("last silent beat", back - 1), ("first beat back", back),
                        ("100 beats after the return", back + 100),
                        ("1,000 beats after the return", back + 1000)):
        if beat < len(a_states):
            print("check: model a and b in use at the %s (beat %d): X %.4f %+.4f, Y %.4f %+.4f"
                  % (label, beat, a_states[beat, 0], b_states[beat, 0], a_states[beat, 1],
                     b_states[beat, 1]))
    span = slice(first, min(back + 200, len(a_states)))
    print("check: model a from %.4f to %.4f and b from %+.4f to %+.4f between the silence and "
          "200 beats after the return" % (a_states[span].min(), a_states[span].max(),
                                           b_states[span].min(), b_states[span].max()))
    bounds = {name: count for name, count in model.saturations.items()
              if name.startswith(("a ", "b "))}
    print("check: model coefficient limits reached %s" % (bounds or "never"))


def run_reference(adc, samples, gains):
    """The chain reference's front end, (beats, 2, samples, 2) in output LSBs."""
    front = reference.FrontEnd(samples, gain=gains)
    outputs = [front.process(adc[:, beat * samples:(beat + 1) * samples])
               for beat in range(adc.shape[1] // samples)]
    outputs = np.array(outputs)
    return np.stack([outputs.real, outputs.imag], axis=-1)


def locate(capture, model, near):
    """First model beat of the capture, or None with the closest start and its differences."""
    best = (None, None)
    for start in range(max(near - SEARCH_BEATS, 0), near + SEARCH_BEATS):
        if start + len(capture) > len(model):
            break
        differing = int(np.sum(model[start:start + len(capture)] != capture))
        if differing == 0:
            return start, 0
        if best[1] is None or differing < best[1]:
            best = (start, differing)
    return None, best


def main(argv):
    args = toptest.options(argv, check=True)
    out = pathlib.Path(args.out)
    meta = json.loads((out / "run.json").read_text())
    samples = 2 * meta["symbols_per_beat"]
    failures = []
    notes = toptest.read_notes(out)
    adc = vectors.read_adc(out / "adc.hex", samples).astype(np.int64)
    beat_index, beat_cycle = vectors.read_beat_log(out / "adc_log.txt")
    played = len(beat_index)
    print("check: %d ADC beats played of %d" % (played, meta["beats"]), flush=True)

    # Run the models on the beats played
    print("check: front-end model on the beats as taken", flush=True)
    model, traced = run_front_end(adc[:, :played * samples], beat_cycle, samples,
                                  meta.get("gains", [256] * 4))
    print("check: chain reference front end on the same beats", flush=True)
    chain = run_reference(adc[:, :played * samples], samples, meta.get("gains", [256] * 4))

    # Set the tolerance from the model in settled noise and from the noise of one window
    window = meta["capture_beats"]
    first = meta["silence_first"]
    ratios = [power_ratio(model[start:start + window])
              for start in range(256, first - window + 1, window)]
    model_sigma = float(np.std(np.concatenate(ratios)))
    estimate_sigma = math.sqrt(4.0 / (window * samples))
    tolerance = SIGMAS * max(model_sigma, estimate_sigma)
    print("check: Q/I power over %d-beat windows before the silence, model spread %.4f over %d "
          "windows, estimate noise %.4f, tolerance %.3f" % (window, model_sigma, 2 * len(ratios),
                                                           estimate_sigma, tolerance))

    result = {"tolerance": tolerance, "captures": []}
    back = first + meta["silence_beats"]
    report_trace(traced, first, back)
    for number in range(toptest.note(notes, "captures", failures) or 0):
        near = toptest.note(notes, "capture_start_beat_%d" % number, failures)
        capture = decode_tap(toptest.read_capture(out, number), samples)
        if len(capture) != window or near is None:
            failures.append("capture %d holds %d beats, expected %d" % (number, len(capture),
                                                                       window))
            continue

        # Match the captured beats with the model's outputs
        start, closest = locate(capture, model, near)
        if start is None:
            start = closest[0]
            failures.append("capture %d matches no run of model beats, closest from beat %d "
                            "with %d of %d values differing" % (number, start, closest[1],
                                                                capture.size))
        else:
            print("check: capture %d equals model output beats %d to %d"
                  % (number, start, start + window - 1))

        # Compare Q/I power of the design, the model and the chain reference
        design = power_ratio(capture)
        expected = power_ratio(model[start:start + window])
        floating = power_ratio(chain[start:start + window])
        where = "%d beats after the return" % (start - back) if start >= back else \
            "%d beats before the silence" % (first - start)
        entry = {"first_beat": start, "design": design.tolist(), "model": expected.tolist(),
                 "chain_reference": floating.tolist()}
        result["captures"].append(entry)
        for pol, name in enumerate("XY"):
            print("check: capture %d, %s, output %s Q/I power %.3f, model %.3f, chain reference "
                  "%.3f" % (number, where, name, design[pol], expected[pol], floating[pol]))
            if abs(design[pol] - 1) > tolerance:
                failures.append("capture %d (%s): output %s Q/I power %.3f, more than %.3f "
                                "from 1" % (number, where, name, design[pol], tolerance))
        coefficient_checks(number, capture, traced, start, failures)

    (out / "result.json").write_text(json.dumps(result, indent=1))
    for failure in failures:
        print("check: FAIL %s" % failure)
    if failures:
        raise SystemExit(1)
    print("check: passed")


if __name__ == "__main__":
    main(sys.argv[1:])
