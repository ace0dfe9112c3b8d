# Gearbox overflow, its status and re-acquisition at full rate and +100 ppm

import math
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402


def overflow_checks(out, matched, record, meta, errors_per_superframe=16, errors_per_part=16,
                    error_rate=0.0):
    failures = []
    notes = toptest.read_notes(out)
    samples = 2 * meta["symbols_per_beat"]
    played = toptest.note(notes, "beats_played", failures)
    slips = toptest.note(notes, "tr_slip_count", failures)
    overflows = toptest.note(notes, "tr_overflow_count", failures)
    tr_status = toptest.note(notes, "tr_status", failures)
    irq = toptest.note(notes, "irq_status", failures)
    at_lock = toptest.note(notes, "overflow_count_at_lock", failures)
    irq_at_lock = toptest.note(notes, "irq_at_lock", failures)
    if None in (played, slips, overflows, tr_status, irq, at_lock, irq_at_lock):
        return failures

    # Expect no overflow before the first lock
    if at_lock != 0 or irq_at_lock >> 1 & 1:
        failures.append("overflow before the first lock (count %d, IRQ_STATUS %03x)"
                        % (at_lock, irq_at_lock))

    # Slips follow the offset, each one adding a sample at full rate
    high = math.ceil(meta["clock_ppm"] * 1e-6 * samples * played) + 2
    print("check: TR_SLIP_COUNT %d, at most %d for %.0f ppm" % (slips, high, meta["clock_ppm"]))
    if slips > high:
        failures.append("TR_SLIP_COUNT %d above %d" % (slips, high))

    # From an empty residue the first drop needs 2S + 1 surplus samples and each later one S
    expected = max(0, (slips - samples - 1) // samples)
    print("check: TR_OVERFLOW_COUNT %d, %d expected from %d slips" % (overflows, expected, slips))
    if abs(overflows - expected) > 1:
        failures.append("TR_OVERFLOW_COUNT %d, %d expected from %d slips"
                        % (overflows, expected, slips))
    if not tr_status >> 1 & 1:
        failures.append("TR_STATUS.overflow clear at the end, TR_STATUS %08x" % tr_status)
    if not irq >> 1 & 1:
        failures.append("IRQ_STATUS.gearbox_overflow clear, IRQ_STATUS %03x" % irq)

    # One lock before the first overflow and one after each
    drops = notes.get("overflow_beat", [])
    relocks = notes.get("relock_beat", [])
    segments = len(set(toptest.lock_segments(record).tolist()))
    print("check: %d overflows seen, %d re-acquisitions, %d locks at the LLR port"
          % (len(drops), len(relocks), segments))
    if len(drops) != overflows - at_lock:
        failures.append("%d overflows seen by polling, the counter rose by %d"
                        % (len(drops), overflows - at_lock))
    if len(relocks) != len(drops):
        failures.append("%d re-acquisitions after %d overflows" % (len(relocks), len(drops)))
    if segments != len(relocks) + 1:
        failures.append("%d locks at the LLR port, %d expected" % (segments, len(relocks) + 1))

    # Clean superframes, and the beats around each drop in their places
    for _, index, wrong, _ in matched:
        if wrong > errors_per_superframe:
            failures.append("superframe %d has %d bit errors" % (index, wrong))
    failures += toptest.partial_superframe_checks(out, record, matched, meta, errors_per_part,
                                                  error_rate)
    return failures


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], extra=overflow_checks)
