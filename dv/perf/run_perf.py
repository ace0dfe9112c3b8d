#!/usr/bin/env python3
"""DP-QPSK bit error rate at 128 symbols per beat (use case 2, fixed dispersion)."""

import argparse
import json
import math
import os
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import channel  # noqa: E402
import reference  # noqa: E402
import toptest  # noqa: E402
import vectors  # noqa: E402

TEST = ROOT / "dv" / "top" / "top_qpsk_fixed_cd"
TARGET_BER = 2e-2
CLOSED_FORM_MARGIN_DB = 1.0
MODEL_MARGIN_DB = 0.3


def use_case_2(snr_db, diff_encode):
    return channel.Channel(mode="qpsk", diff_encode=diff_encode, cd_ps_nm=2400.0, dgd_ps=50.0,
                           pdl_db=1.5, sop="random", freq_offset_hz=2.5e9, linewidth_hz=500e3,
                           snr_db=snr_db, adc_rms=32.0)


def snr_at(points, target=TARGET_BER):
    """SNR where log BER crosses the target, by linear interpolation."""
    points = sorted((snr, ber) for snr, ber in points if ber > 0)
    for (snr_low, ber_low), (snr_high, ber_high) in zip(points, points[1:]):
        if ber_low >= target >= ber_high:
            slope = (math.log10(ber_high) - math.log10(ber_low)) / (snr_high - snr_low)
            return snr_low + (math.log10(target) - math.log10(ber_low)) / slope
    return None


def simulate(out, symbols, seed):
    runner = os.environ.get("CHD_SIM_RUN")
    if not runner:
        raise SystemExit("perf: CHD_SIM_RUN is not set; run through make perf")
    with open(out / "sim.log", "w") as log:
        result = subprocess.run([runner, str(TEST / "test.f"), str(symbols), str(out), str(seed)],
                                cwd=out, stdout=log, stderr=subprocess.STDOUT)
    text = (out / "sim.log").read_text(errors="replace")
    return result.returncode == 0 and "TEST PASSED" in text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "perf"))
    parser.add_argument("--symbols-per-beat", type=int, default=128)
    parser.add_argument("--snrs", type=float, nargs="+", default=[5.0, 6.0, 7.0, 8.0])
    parser.add_argument("--superframes", type=int, default=40)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--differential", choices=("off", "on", "both"), default="both")
    parser.add_argument("--reference-only", action="store_true",
                        help="measure the floating-point model alone")
    options = parser.parse_args()
    build = pathlib.Path(options.build).resolve()
    symbols = options.symbols_per_beat
    variants = {"off": [False], "on": [True], "both": [False, True]}[options.differential]

    closed_form = toptest.qpsk_snr_of_ber(TARGET_BER)
    results = {"symbols_per_beat": symbols, "target_ber": TARGET_BER,
               "closed_form_snr_db": closed_form, "runs": [], "summary": []}
    failures = []
    for diff_encode in variants:
        model_points, design_points = [], []
        for snr in options.snrs:
            name = "qpsk_%s_%.1fdB" % ("diff" if diff_encode else "plain", snr)
            out = build / name
            out.mkdir(parents=True, exist_ok=True)
            start = time.time()
            print("perf: %s, generating" % name, flush=True)
            link = use_case_2(snr, diff_encode)
            toptest.generate(["--out", str(out), "--seed", str(options.seed),
                              "--symbols-per-beat", str(symbols)], link, options.superframes,
                             {"lock_beats": 3000, "watchdog_cycles": 40 * options.superframes *
                              8192 // symbols, "fe_gain": 512})
            tx, meta = vectors.load_truth(out)

            # Floating-point model on the same samples
            run = {"name": name, "snr_db": snr, "differential": diff_encode}
            try:
                model = reference.chain_ber(out, meta)
                model_points.append((snr, model["ber"]))
                run.update({"model_ber": model["ber"], "model_bits": model["bits"],
                            "model_clock_beats": model["steps"].get("clock"),
                            "model_preload": model["preload"]})
            except RuntimeError as error:
                failures.append("%s: model: %s" % (name, error))

            # Design under test
            if not options.reference_only:
                print("perf: %s, simulating" % name, flush=True)
                passed = simulate(out, symbols, options.seed)
                run["design_clock_beats"] = toptest.read_notes(out).get("step_2_beats", [None])[-1]
                if passed:
                    _, errors, bits, problems, _, _ = toptest.match_superframes(out, symbols)
                    if bits and not problems:
                        run.update({"design_ber": errors / bits, "design_bits": bits})
                        design_points.append((snr, errors / bits))
                    else:
                        failures.append("%s: %s" % (name, "; ".join(problems) or "no bits"))
                else:
                    failures.append("%s: simulation did not pass, see %s" % (name, out / "sim.log"))
            run["seconds"] = round(time.time() - start, 1)
            results["runs"].append(run)
            print("perf: %s" % json.dumps(run), flush=True)

        # Required SNR at the target BER
        summary = {"differential": diff_encode, "model_snr_db": snr_at(model_points)}
        if summary["model_snr_db"] is None:
            failures.append("differential %s: the model's points do not bracket BER %.0e"
                            % (diff_encode, TARGET_BER))
        if not options.reference_only:
            summary["design_snr_db"] = snr_at(design_points)
            design, model = summary["design_snr_db"], summary["model_snr_db"]
            if design is None:
                failures.append("differential %s: the design's points do not bracket BER %.0e"
                                % (diff_encode, TARGET_BER))
            else:
                summary["design_minus_closed_form_db"] = design - closed_form
                if design - closed_form > CLOSED_FORM_MARGIN_DB:
                    failures.append("differential %s: %.2f dB from the closed form, target %.1f"
                                    % (diff_encode, design - closed_form, CLOSED_FORM_MARGIN_DB))
            if design is not None and model is not None:
                summary["design_minus_model_db"] = design - model
                if design - model > MODEL_MARGIN_DB:
                    failures.append("differential %s: %.2f dB from the model, target %.1f"
                                    % (diff_encode, design - model, MODEL_MARGIN_DB))
        results["summary"].append(summary)

    results["failures"] = failures
    results["complete"] = not options.reference_only
    (build / "perf_results.json").write_text(json.dumps(results, indent=1))
    print("perf: closed-form Gray QPSK needs %.2f dB for BER %.0e" % (closed_form, TARGET_BER))
    for summary in results["summary"]:
        print("perf: %s" % json.dumps(summary))
    print("perf: results in %s" % (build / "perf_results.json"))
    for failure in failures:
        print("perf: FAIL %s" % failure)
    if options.reference_only:
        print("perf: model only, the design targets were not measured")
        sys.exit(1)
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
