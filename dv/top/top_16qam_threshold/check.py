# Bit error rate and RDE rings of the DP-16QAM chain near the threshold SNR against the model

import json
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import framing  # noqa: E402
import reference  # noqa: E402
import toptest  # noqa: E402
from gen import ACQUISITION_SUPERFRAMES, MEASURED_SNR_DB  # noqa: E402

SETTLE_SUPERFRAMES = 2
MARGIN_DB = 0.3

# The BER margin plus the spread of the median of a dozen one-superframe estimates
RING_MARGIN_DB = 0.5


def measured(index):
    return index >= ACQUISITION_SUPERFRAMES + SETTLE_SUPERFRAMES


def ring_offset(noise_variance):
    """Ring offset N from the status noise estimate, as chd_llr forms it."""
    clamped = min(reference.Demapper.NOISE_HIGH, max(reference.Demapper.NOISE_LOW, noise_variance))
    return (clamped * 1179640 + 2 ** 15) >> 16


def ring_checks(out, matched, record, model_offsets, failures):
    """RDE on and the ring offset in every measured superframe, against the model's."""
    notes = toptest.read_notes(out)
    starts = np.flatnonzero(record["sf_start"])
    index_of = {start: index for start, index, _, _ in matched}
    offsets = []
    for count, rings, noise in zip(notes.get("ring_superframe", []), notes.get("mimo_rde", []),
                                   notes.get("llr_noise", [])):
        index = index_of.get(starts[count - 1]) if count <= len(starts) else None
        if index is None or not measured(index - 1):
            continue
        offset = rings >> 8 & 0x1FFFF
        print("check: superframe %d, MIMO_RDE %06x (offset %d), LLR_NOISE %05x"
              % (index, rings, offset, noise))
        if rings & 7 != 7 or not noise >> 17 & 1:
            failures.append("superframe %d not on RDE with a valid estimate: MIMO_RDE %06x, "
                            "LLR_NOISE %05x" % (index, rings, noise))
            continue
        if offset != ring_offset(noise & 0xFFFF):
            failures.append("superframe %d: ring offset %d, %d from noise_variance %d"
                            % (index, offset, ring_offset(noise & 0xFFFF), noise & 0xFFFF))
        offsets.append(offset)
    if len(offsets) < 8:
        failures.append("RDE seen in %d measured superframes, at least 8 needed" % len(offsets))
    if not offsets or not model_offsets:
        failures.append("no ring offset to compare (design %d, model %d)"
                        % (len(offsets), len(model_offsets)))
        return {}
    design, model = float(np.median(offsets)), float(np.median(model_offsets))
    apart = 10 * math.log10(design / model)
    print("check: median ring offset %.0f, model %.0f, %.2f dB apart, %.1f dB allowed"
          % (design, model, apart, RING_MARGIN_DB))
    if abs(apart) > RING_MARGIN_DB:
        failures.append("median ring offset %.0f is %.2f dB from the model's %.0f"
                        % (design, apart, model))
    return {"ring_offset": design, "model_ring_offset": model, "ring_superframes": len(offsets)}


def main(argv):
    args = toptest.options(argv, check=True)
    out = pathlib.Path(args.out)
    matched, _, _, failures, record, meta = toptest.match_superframes(out, args.symbols_per_beat)

    # Count the design's errors after the step and its settling
    kept = [(index, wrong) for _, index, wrong, _ in matched if measured(index)]
    data_bits = int(np.sum(framing.symbol_kinds() == framing.KIND_DATA)) * 2 * 4
    errors = sum(wrong for _, wrong in kept)
    bits = len(kept) * data_bits
    print("check: %d superframes at %.2f dB, %d bit errors in %d bits"
          % (len(kept), MEASURED_SNR_DB, errors, bits))
    if len(kept) < 10:
        failures.append("%d superframes measured at %.2f dB, at least 10 needed"
                        % (len(kept), MEASURED_SNR_DB))

    # Bound the design by the model at 0.3 dB less SNR
    model_wrong, model_bits, model_offsets = toptest.model_errors(out, meta, measured)
    result = {"superframes": len(kept), "errors": errors, "bits": bits}
    result.update(ring_checks(out, matched, record, model_offsets, failures))
    if model_bits == 0:
        failures.append("the model delivered no superframe after the SNR step")
    elif bits:
        ber = errors / bits
        model_ber = model_wrong / model_bits
        snr, bound, allowed = toptest.bound_errors("16qam", model_ber, bits, MARGIN_DB)
        design_snr = toptest.snr_of_ber("16qam", ber)
        closed_form = toptest.gray_ber("16qam", MEASURED_SNR_DB)
        print("check: design BER %.3e (%.2f dB effective), model BER %.3e (%.2f dB effective), "
              "closed form %.3e" % (ber, design_snr, model_ber, snr, closed_form))
        print("check: design %.2f dB from the model, bound %.3e, %d errors allowed"
              % (snr - design_snr, bound, allowed))
        result.update({"ber": ber, "model_ber": model_ber, "model_errors": model_wrong,
                       "model_bits": model_bits, "design_minus_model_db": snr - design_snr,
                       "ber_bound": bound, "errors_allowed": allowed})
        if errors > allowed:
            failures.append("%d bit errors, the model bound allows %d" % (errors, allowed))

        # RDE on raised rings must need no more SNR than CMA tracking, within the margin
        cma_wrong, cma_bits = toptest.model_errors(out, meta, measured, rde_enable=False)[:2]
        if cma_bits:
            cma_snr = toptest.snr_of_ber("16qam", cma_wrong / cma_bits)
            print("check: model on CMA tracking BER %.3e (%.2f dB effective), RDE %.2f dB from it"
                  % (cma_wrong / cma_bits, cma_snr, cma_snr - snr))
            result.update({"cma_model_ber": cma_wrong / cma_bits,
                           "rde_minus_cma_db": cma_snr - snr})
            if snr < cma_snr - MARGIN_DB:
                failures.append("the model on RDE needs %.2f dB more than on CMA tracking"
                                % (cma_snr - snr))
        else:
            failures.append("the model on CMA tracking delivered no superframe after the step")

    (out / "result.json").write_text(json.dumps(result, indent=1))
    for failure in failures:
        print("check: FAIL %s" % failure)
    if failures:
        raise SystemExit(1)
    print("check: passed")


if __name__ == "__main__":
    main(sys.argv[1:])
