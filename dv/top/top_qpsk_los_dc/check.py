# Superframes before a silence with DC on the lanes and after its return, against the reference

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import reference  # noqa: E402
import toptest  # noqa: E402

los = toptest.load_test_module("top_los", "check")


def after_return(out, meta):
    """The reference acquiring from the first beat after the silence, as the receiver must."""
    symbol, length = meta["silence"][0]
    first = -(-2 * (symbol + length) // (2 * meta["symbols_per_beat"]))
    print("check: reference chain from ADC beat %d, the first after the silence" % first)
    return reference.chain_ber(out, meta, first_beat=first)


if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], reference=after_return, extra=los.loss_checks)
