# Stimulus for tagged mode commits swept across the superframe at 87 % beat duty

import math
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import toptest  # noqa: E402

LATE_TEST = toptest.load_test_module("top_commit_late", "gen")
LINK = LATE_TEST.LINK
START_SYMBOL = LATE_TEST.MODE_TEST.START_SYMBOL

DUTY_PERCENT = 87
LOCK_BEATS = 5000
AHEAD = {16: 1, 32: 1, 64: 2, 128: 4}
EVEN_POINTS = {16: 12, 32: 12, 64: 8, 128: 8}

# Issue windows at 87 % duty from the Shadow commit table, in beats, used only to place
# the extra points and to pick the tag that should reach the transmitter's switch. At
# P = 64 and 128 the window ends after the last delay, so no point is added there.
WINDOW_BEATS = {16: 390, 32: 127, 64: 125, 128: 117}
WINDOW_STEPS = {16: (-16, -4, 4, 16), 32: (-16, -4, 4, 16), 64: (), 128: ()}

# Keep the last commit this many cycles before the next tag update, so that the tag read
# back after the commit cannot have moved before it
END_GUARD_CYCLES = 24


def plan(symbols):
    """Delays, switch superframes and register settings of one run."""
    beats = framing.SUPERFRAME // symbols
    period = beats * 100.0 / DUTY_PERCENT
    window = round(WINDOW_BEATS[symbols] * 100.0 / DUTY_PERCENT)
    last = int(period) - END_GUARD_CYCLES

    # Sweep the whole superframe, then add points around the window's end
    count = EVEN_POINTS[symbols]
    delays = [round(8 + index * (last - 8) / (count - 1)) for index in range(count)]
    delays += [min(max(window + step, 8), last) for step in WINDOW_STEPS[symbols]]
    delays = sorted(set(delays))

    # Space the switches so that the hold of one commit ends before the next tag wanted
    commit_hold = AHEAD[symbols] + 1
    spacing = commit_hold + 2
    first = math.ceil(LOCK_BEATS * symbols / framing.SUPERFRAME) + AHEAD[symbols] + 3
    switches = [first + spacing * index for index in range(len(delays))]
    return {"delays": delays, "switches": switches, "window": window,
            "commit_hold": commit_hold, "superframes": switches[-1] + 4, "period": period}


if __name__ == "__main__":
    argv = sys.argv[1:]
    symbols = toptest.options(argv).symbols_per_beat
    run = plan(symbols)
    total_beats = run["superframes"] * framing.SUPERFRAME // symbols
    settings = {"lock_beats": LOCK_BEATS, "fe_gain": 512,
                "watchdog_cycles": total_beats * 100 // DUTY_PERCENT + 20000,
                "commits": len(run["delays"]), "commit_hold": run["commit_hold"],
                "window_cycles": run["window"]}
    for index, (delay, switch) in enumerate(zip(run["delays"], run["switches"])):
        settings["delay_%d" % index] = delay
        settings["switch_beat_%d" % index] = LATE_TEST.start_beat(switch, symbols)
    modes = ["16qam" if index % 2 == 0 else "qpsk" for index in range(len(run["switches"]))]
    toptest.generate(argv, LINK, run["superframes"], settings,
                     switch=list(zip(run["switches"], modes)))
    print("gen: tag updates every %.1f cycles, window %d cycles, COMMIT_HOLD %d"
          % (run["period"], run["window"], run["commit_hold"]))
    for index, (delay, switch) in enumerate(zip(run["delays"], run["switches"])):
        print("gen: commit %d, %d cycles after a tag update, %s from superframe %d (ADC beat %d)"
              % (index, delay, modes[index], switch, settings["switch_beat_%d" % index]))
