# Input SNR of the design against the model and the emulator

import json
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

ACCURACY_DB = 0.3


def main():
    args = toptest.options(sys.argv[1:], check=True)
    out = pathlib.Path(args.out)
    expected = json.loads((out / "expected.json").read_text())
    path = out / "input_snr.txt"
    design = [int(line) for line in path.read_text().split()] if path.exists() else []
    failures = []
    if len(design) != len(expected["values"]):
        failures.append("%d readings against %d model windows" % (len(design),
                                                                  len(expected["values"])))

    # Compare every window with the model bit for bit and with the emulator's figure
    for number, (got, model, truth) in enumerate(zip(design, expected["values"],
                                                     expected["truth"])):
        print("check: window %d, design %.3f dB, model %.3f dB, emulator %.1f dB"
              % (number, got / 256, model / 256, truth))
        if got != model:
            failures.append("window %d reads %d, the model %d" % (number, got, model))
        if abs(got / 256 - truth) > ACCURACY_DB:
            failures.append("window %d is %.3f dB from the emulator" % (number, got / 256 - truth))
    for failure in failures:
        print("check: FAIL %s" % failure)
    print("check: %d windows, %d failures" % (len(design), len(failures)))
    if failures or not design:
        raise SystemExit(1)
    print("check: passed")


if __name__ == "__main__":
    main()
