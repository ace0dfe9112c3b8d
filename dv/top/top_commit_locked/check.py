# Every superframe decoded wholly in the old or the new configuration, switching once

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import toptest  # noqa: E402

ERRORS_PER_SUPERFRAME = 16


def decoded_both_ways(out):
    """The transmitted bits as decoded without and with differential decoding."""
    tx, meta = toptest.vectors.load_truth(out)
    plain = toptest.transmitted_superframes(tx, meta)
    kinds = framing.symbol_kinds()
    differential = np.empty_like(plain)
    for pol in range(2):
        for index in range(meta["superframes"]):
            differential[pol, index] = framing.differential_decode(plain[pol, index], kinds)
    return {"plain": plain, "differential": differential}


def commit_checks(out, matched, record, meta):
    failures = []
    notes = toptest.read_notes(out)
    commit_cycle = toptest.note(notes, "commit_cycle", failures)
    if commit_cycle is None:
        return failures

    # One switch from plain to differential at a superframe boundary
    names = [name for _, _, _, name in matched]
    print("check: decoding per superframe %s" % " ".join(names))
    for start, index, wrong, name in matched:
        if wrong > ERRORS_PER_SUPERFRAME:
            failures.append("superframe %d (%s) has %d bit errors, a mixed superframe or a lost "
                            "symbol" % (index, name, wrong))
    if "differential" not in names:
        failures.append("no superframe decoded differentially after the commit")
        return failures
    switch = names.index("differential")
    if "plain" in names[switch:]:
        failures.append("plain decoding again after the switch: %s" % " ".join(names))
    if switch == 0:
        failures.append("no superframe decoded plain before the commit")

    # The switch falls on the first or second superframe that starts after the commit
    starts_after = [position for position, (start, _, _, _) in enumerate(matched)
                    if record["cycle"][start] > commit_cycle]
    if not starts_after:
        failures.append("no superframe started after the commit")
    elif switch not in starts_after[:2]:
        failures.append("the first differential superframe is received superframe %d; the "
                        "commit at cycle %d allows %s" % (switch, commit_cycle, starts_after[:2]))
    for start, _, _, name in matched:
        if name == "differential" and record["cycle"][start] < commit_cycle:
            failures.append("superframe at cycle %d decoded differentially before the commit"
                            % record["cycle"][start])
    return failures


if __name__ == "__main__":
    argv = sys.argv[1:]
    out = pathlib.Path(toptest.options(argv, check=True).out)
    toptest.check_chain(argv, expected=decoded_both_ways(out), extra=commit_checks)
