# Mode at the LLR port switching at the superframe that each swept commit was issued for

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import toptest  # noqa: E402
from gen import LATE_TEST, START_SYMBOL, plan  # noqa: E402

# Bound each superframe as top_commit_late does
MARGIN_DB = 5.0
TAIL = 1e-6

# Issue the request with the tag when the tag leads the ADC beat count by at least this
# many beats (Shadow commit)
LEAD_MARGIN = 8

# The testbench counts the ADC beats up to three cycles after the count that the rule
# samples, and counts a beat as it is driven, so its lead reads up to 5 beats short.
# Either outcome is accepted within that band.
LEAD_SHORT = 5


def commit_mode(number):
    return 1 if number % 2 == 0 else 0


def mode_name(mode):
    return "16qam" if mode else "qpsk"


def tx_mode(run, index):
    mode = 0
    for number, switch in enumerate(run["switches"]):
        if index >= switch:
            mode = commit_mode(number)
    return mode


def adjacent_to_switch(record, start, beats):
    """Whether the LLR port's mode changes at this superframe's start or end."""
    mode = record["mode"][start]
    before = start - beats >= 0 and record["mode"][start - beats] != mode
    after = start + beats < len(record["mode"]) and record["mode"][start + beats] != mode
    return bool(before or after)


def sweep_checks(out, matched, record, meta):
    failures = []
    symbols = meta["symbols_per_beat"]
    beats = framing.SUPERFRAME // symbols
    run = plan(symbols)
    notes = toptest.read_notes(out)
    segments = toptest.lock_segments(record)

    # Place each superframe in the LLR record, the unmatched ones beside a matched one
    place = {index: start for start, index, _, _ in matched}
    for start, index, _, _ in matched:
        for step in (-1, 1, -2, 2):
            other = start + step * beats
            if (index + step not in place and other >= 0 and other + beats <= len(segments)
                    and segments[other] == segments[start]
                    and segments[other + beats - 1] == segments[start]):
                place[index + step] = other

    def port_modes(index):
        if index not in place:
            return None
        start = place[index]
        return sorted(set(record["mode"][start:start + beats].tolist()))

    # Find where each commit took effect at the LLR port
    applied = []
    for number, (delay, switch) in enumerate(zip(run["delays"], run["switches"])):
        prefix = "commit_%d_" % number
        after = toptest.note(notes, prefix + "after_tag", failures)
        tag = toptest.note(notes, prefix + "tag", failures)
        lead = toptest.note(notes, prefix + "lead", failures)
        waiting = toptest.note(notes, prefix + "waiting", failures)
        if None in (after, tag, lead, waiting):
            break
        target = LATE_TEST.start_beat(switch if delay < run["window"] else switch - 1, symbols)
        tag_beat = target + ((tag - target + 32768) % 65536 - 32768)
        tagged = round((tag_beat * symbols + START_SYMBOL) / framing.SUPERFRAME)
        if lead >= LEAD_MARGIN:
            allowed = [tagged]
        elif lead < LEAD_MARGIN - LEAD_SHORT:
            allowed = [tagged + 1]
        else:
            allowed = [tagged, tagged + 1]
        mode = commit_mode(number)
        seen = next((index for index in (tagged, tagged + 1, tagged + 2)
                     if port_modes(index) == [mode]), None)
        print("check: commit %d of %s %d cycles after the tag update, tag of superframe %d, "
              "lead %d beats, commit_waiting %d, at the LLR port from superframe %s (allowed %s), "
              "transmitter from superframe %d"
              % (number, mode_name(mode), after, tagged, lead, waiting, seen,
                 " or ".join(map(str, allowed)), switch))
        if seen not in allowed:
            failures.append("commit %d with lead %d beats reaches the LLR port at superframe %s, "
                            "expected %s" % (number, lead, seen, " or ".join(map(str, allowed))))
        if waiting and seen is not None and seen != tagged + 1:
            failures.append("commit %d read commit_waiting after it but took effect at the tagged "
                            "superframe %d" % (number, tagged))
        applied.append(seen if seen is not None else allowed[0])

    def port_mode_expected(index):
        mode = 0
        for number, first in enumerate(applied):
            if index >= first:
                mode = commit_mode(number)
        return mode

    # Check every superframe around the switches, and every received one, in its mode
    bits_by_index = {index: (start, wrong) for start, index, wrong, _ in matched}
    tx, _ = toptest.vectors.load_truth(out)
    sent = toptest.transmitted_superframes(tx, meta)
    data = framing.symbol_kinds() == framing.KIND_DATA
    required = range(run["switches"][0] - 2, run["switches"][-1] + 3)
    excluded = []
    for index in sorted(set(required) | set(bits_by_index)):
        expected = port_mode_expected(index)
        modes = port_modes(index)
        if modes is None:
            failures.append("superframe %d, near a switch, not received whole" % index)
            continue
        if modes != [expected]:
            failures.append("superframe %d reaches the port with modes %s, expected %s"
                            % (index, modes, mode_name(expected)))
        if tx_mode(run, index) != expected:
            excluded.append(index)
            print("check: superframe %d sent in %s and processed in %s, not counted"
                  % (index, mode_name(tx_mode(run, index)), mode_name(expected)))
            continue
        if index not in bits_by_index:
            failures.append("superframe %d sent and processed in %s matches no transmitted "
                            "superframe" % (index, mode_name(expected)))
            continue
        width = 4 if expected else 2
        got = toptest.decoded_bits(record, place[index], symbols, width)[:, data]
        wrong = int(np.sum(got != sent[:, index, data, :width]))
        bound = toptest.gray_ber(mode_name(expected), meta["snr_db"] - MARGIN_DB)
        allowed = toptest.poisson_upper(bound * got.size, TAIL)
        print("check: superframe %d in %s, %d bit errors in %d bits (%.2e), %d allowed"
              % (index, mode_name(expected), wrong, got.size, wrong / got.size, allowed))
        if wrong > allowed:
            failures.append("superframe %d has %d bit errors in %s, %d allowed"
                            % (index, wrong, mode_name(expected), allowed))
    print("check: %d commits, %d took effect one superframe off the transmitter's switch"
          % (len(applied), len(excluded)))
    if len(applied) < len(run["delays"]):
        failures.append("%d of %d commits performed" % (len(applied), len(run["delays"])))
    return failures


if __name__ == "__main__":
    argv = sys.argv[1:]
    symbols = toptest.options(argv, check=True).symbols_per_beat
    beats = framing.SUPERFRAME // symbols
    toptest.check_chain(argv, extra=sweep_checks,
                        may_fail=lambda record, start: adjacent_to_switch(record, start, beats))
