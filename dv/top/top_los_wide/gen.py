# Stimulus for a loss of signal whose return restarts the centre search two bins from zero

import dataclasses
import importlib.util
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

HERE = pathlib.Path(__file__).resolve().parent
SPEC = importlib.util.spec_from_file_location("flip_gen", HERE.parent / "top_los_flip" / "gen.py")
FLIP = importlib.util.module_from_spec(SPEC)
SPEC.loader.exec_module(FLIP)

# Place the carrier 1.75 bins off at P = 16, beyond the 2.5 GHz of the requirements but inside the
# centre range, so that the centre before the loss is two bins from the restart at zero
OFFSET_HZ = 3.5e9

LINK = dataclasses.replace(FLIP.LINK, freq_offset_hz=OFFSET_HZ,
                           freq_steps=((FLIP.LOSS_FIRST, -OFFSET_HZ),))

if __name__ == "__main__":
    loss = toptest.load_test_module("top_los", "gen")
    settings = loss.generate(sys.argv[1:], LINK, FLIP.SUPERFRAMES,
                             {"offset_mhz": round(OFFSET_HZ / 1e6)})
    print("gen: loss of signal from stream symbol %d for %d symbols, threshold %d, offset %+.1f"
          " GHz before and %+.1f GHz after" % (FLIP.LOSS_FIRST, FLIP.LOSS_SYMBOLS,
                                             settings["los_threshold"], OFFSET_HZ / 1e9,
                                             -OFFSET_HZ / 1e9))
