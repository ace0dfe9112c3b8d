# Corrupted symbols around forced phase jumps in the top-level tests

import numpy as np

CORRUPTED_PER_JUMP = 128
WINDOW = 2048


def count_jumps(corrupted, jumps, kind, failures, each=None):
    """Corrupted symbols in the window after each jump, per polarization, summed over the jumps.

    corrupted maps a transmitted superframe index to its corrupted data symbols (two rows, one per
    polarization). each, if given, is called with the superframe, position and counts of a jump.
    """
    counted = np.zeros(2, dtype=int)
    for superframe, position, quarters in jumps:
        following = superframe + 1
        if superframe not in corrupted or following not in corrupted:
            failures.append("superframes %d and %d around the %s were not both received"
                            % (superframe, following, kind))
            continue
        joined = np.concatenate((corrupted[superframe], corrupted[following]), axis=1)
        count = joined[:, position:position + WINDOW].sum(axis=1)
        counted += count
        print("check: %s of %d quarter turns at symbol %d of superframe %d corrupts %s symbols"
              % (kind, quarters, position, superframe, count.tolist()))
        if count.max() > CORRUPTED_PER_JUMP:
            failures.append("%s at superframe %d symbol %d corrupts %d symbols, at most %d"
                            % (kind, superframe, position, count.max(), CORRUPTED_PER_JUMP))
        if each is not None:
            each(superframe, position, count)
    return counted


def stray_checks(corrupted, counted, kind, failures):
    """Allow only noise errors, four per received superframe, away from the jumps."""
    total = sum(wrong.sum(axis=1) for wrong in corrupted.values()) if corrupted else np.zeros(2)
    stray = int(np.max(total - counted)) if corrupted else 0
    print("check: %d corrupted symbols away from the %ss" % (stray, kind))
    if stray > 4 * len(corrupted):
        failures.append("%d corrupted symbols away from the %ss" % (stray, kind))
