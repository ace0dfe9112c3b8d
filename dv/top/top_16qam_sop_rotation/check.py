# Bit error rate, lock and polarization of the DP-16QAM chain under SOP rotation

import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import toptest  # noqa: E402
from gen import ACQUISITION_SUPERFRAMES, MEASURED_SNR_DB, SOP_RATE_RAD_S  # noqa: E402

SETTLE_SUPERFRAMES = 2
MARGIN_DB = 0.3
LOSS_OF_LOCK_BIT = 3
SINGULARITY_BIT = 4


def measured(index):
    return index >= ACQUISITION_SUPERFRAMES + SETTLE_SUPERFRAMES


def lock_checks(out, matched, record):
    """One lock from the first superframe on, no loss of lock and no re-seed after it."""
    failures = []
    notes = toptest.read_notes(out)
    irq = toptest.note(notes, "irq_status", failures)
    at_lock = toptest.note(notes, "singularities_at_lock", failures)
    at_end = toptest.note(notes, "singularities_at_end", failures)
    if None in (irq, at_lock, at_end):
        return failures
    print("check: IRQ_STATUS %03x at the end, MIMO_SINGULARITY_COUNT %d at lock and %d at the end"
          % (irq, at_lock, at_end))
    if irq >> LOSS_OF_LOCK_BIT & 1:
        failures.append("loss of lock after the first lock")
    if irq >> SINGULARITY_BIT & 1 or at_end != at_lock:
        failures.append("singularity after the first lock")
    segments = toptest.lock_segments(record)
    if matched and len({int(segments[start]) for start, _, _, _ in matched}) > 1:
        failures.append("the LLR port left lock between superframes")
    return failures


def main(argv):
    args = toptest.options(argv, check=True)
    out = pathlib.Path(args.out)
    matched, _, _, failures, record, meta = toptest.match_superframes(out, args.symbols_per_beat)
    failures += lock_checks(out, matched, record)

    # Count the design's errors after the step and its settling
    kept = [(index, wrong) for _, index, wrong, _ in matched if measured(index)]
    data_bits = int(np.sum(framing.symbol_kinds() == framing.KIND_DATA)) * 2 * 4
    errors = sum(wrong for _, wrong in kept)
    bits = len(kept) * data_bits
    print("check: SOP turning at %.0f krad/s, %d superframes at %.2f dB, %d bit errors in %d bits"
          % (SOP_RATE_RAD_S / 1e3, len(kept), MEASURED_SNR_DB, errors, bits))
    if len(kept) < 10:
        failures.append("%d superframes measured at %.2f dB, at least 10 needed"
                        % (len(kept), MEASURED_SNR_DB))

    # Bound the design by the model on the same rotating channel at 0.3 dB less SNR
    model_wrong, model_bits = toptest.model_errors(out, meta, measured)[:2]
    result = {"superframes": len(kept), "errors": errors, "bits": bits}
    if model_bits == 0:
        failures.append("the model delivered no superframe after the SNR step")
    elif bits:
        ber = errors / bits
        model_ber = model_wrong / model_bits
        snr, bound, allowed = toptest.bound_errors("16qam", model_ber, bits, MARGIN_DB)
        design_snr = toptest.snr_of_ber("16qam", ber)
        print("check: design BER %.3e (%.2f dB effective), model BER %.3e (%.2f dB effective)"
              % (ber, design_snr, model_ber, snr))
        print("check: design %.2f dB from the model, bound %.3e, %d errors allowed"
              % (snr - design_snr, bound, allowed))
        result.update({"ber": ber, "model_ber": model_ber, "model_errors": model_wrong,
                       "model_bits": model_bits, "design_minus_model_db": snr - design_snr,
                       "ber_bound": bound, "errors_allowed": allowed})
        if errors > allowed:
            failures.append("%d bit errors, the model bound allows %d" % (errors, allowed))

    (out / "result.json").write_text(json.dumps(result, indent=1))
    for failure in failures:
        print("check: FAIL %s" % failure)
    if failures:
        raise SystemExit(1)
    print("check: passed")


if __name__ == "__main__":
    main(sys.argv[1:])
