# Check the self-test's recorded files

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import vectors  # noqa: E402


def llr_pattern(beat, symbols):
    """The stand-in source's LLR of every position, as tb.sv computes it."""
    symbol = np.arange(symbols)[:, None, None]
    pol = np.arange(2)[None, :, None]
    position = np.arange(4)[None, None, :]
    value = (beat * 7 + symbol * 5 + pol * 3 + position) % 61 - 30
    return np.where(value == 0, 1, value)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    options = parser.parse_args()
    out = pathlib.Path(options.out)
    symbols = options.symbols_per_beat
    failures = 0

    # Compare what the player drove with the file
    sent = vectors.read_adc(out / "adc.hex", 2 * symbols)
    seen = vectors.read_adc(out / "adc_seen.hex", 2 * symbols)
    if seen.shape[1] == 0 or not np.array_equal(seen, sent[:, :seen.shape[1]]):
        print("check: ADC beats seen on the bus differ from the file")
        failures += 1
    else:
        print("check: %d ADC beats match the file" % (seen.shape[1] // (2 * symbols)))

    # Check the paced sections of the player's log
    index, cycle = vectors.read_beat_log(out / "adc_log.txt")
    duty = np.loadtxt(out / "adc_duty.txt", dtype=np.int64, ndmin=2)
    for first, last, percent, tolerance in duty:
        inside = (index >= first) & (index < last)
        span = cycle[inside][-1] - cycle[inside][0] + 1
        measured = 100.0 * inside.sum() / span
        print("check: beats %d to %d at %.1f %% of cycles, set %d %%" % (first, last, measured, percent))
        if abs(measured - percent) > tolerance + 0.5 or (percent < 100 and measured == 100):
            failures += 1

    # Compare the LLR sink's record with the stand-in source
    record = vectors.read_llr(out / "llr.txt", symbols)
    if len(record["cycle"]) == 0:
        print("check: LLR record is empty")
        failures += 1
    for beat, llr in enumerate(record["llr"]):
        expected = llr_pattern(beat, symbols) * record["mask"][beat][:, None, None]
        expected[:, :, 2:] = 0
        if not np.array_equal(llr, expected):
            print("check: LLR beat %d differs from the source" % beat)
            failures += 1
            break
    print("check: %d LLR beats parsed, %d superframe starts" % (len(record["cycle"]),
                                                                 record["sf_start"].sum()))
    if failures:
        print("check: %d failures" % failures)
        sys.exit(1)
    print("check: passed")


if __name__ == "__main__":
    main()
