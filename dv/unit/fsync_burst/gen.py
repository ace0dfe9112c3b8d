"""Phase excursions over one to four pilots and slips 0 to 8 symbols after a pilot, at the QPSK threshold SNR."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fsync_model"))
import fsync_gen  # noqa: E402

SUPERFRAME = 8192
SLOT = 64
FIRST_FRAME = 4
FIRST_SLOT = 4
LAST_SLOT = 110
SPACING = 14


def events():
    """Slips as (pol, position, quarters): excursions first, then single slips."""
    plan = []
    for span in range(1, 5):
        for delay in range(9):
            plan.append(("excursion", span, delay))
    for delay in range(9):
        plan.append(("single", 0, delay))
    cursor = [FIRST_FRAME * 128 + FIRST_SLOT, FIRST_FRAME * 128 + FIRST_SLOT]
    slips = []
    for number, (kind, span, delay) in enumerate(plan):
        pol = number % 2
        if cursor[pol] % 128 > LAST_SLOT:
            cursor[pol] += 128 - cursor[pol] % 128 + FIRST_SLOT
        pilot = cursor[pol]
        quarters = 1 if (number // 2) % 2 == 0 else 3
        if kind == "single" and delay == 4:
            quarters = 2
        slips.append((pol, pilot * SLOT + delay, quarters))
        if kind == "excursion":
            # The pilots from the first rotated one to the last number exactly span
            last = pilot + span if delay > 0 else pilot + span - 1
            slips.append((pol, last * SLOT + 1 + (7 * delay + 3 * span) % 62, 4 - quarters))
        cursor[pol] += SPACING
    return slips


scenario = fsync_gen.defaults()
scenario.update({
    "superframes": 10,
    "sigma": 512.0 / 2.054,
    "rotation": (1, 2),
    "skew": 2,
    "threshold": 40,
    "slips": events(),
    "flag_slips": 1,
    "spurious_flags": 1.0 / 256,
    "spurious_from": FIRST_FRAME,
    "count_offsets": 1,
})

if __name__ == "__main__":
    fsync_gen.main(scenario)
