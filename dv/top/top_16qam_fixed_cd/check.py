# Bit error rate, latency and re-centre of the DP-16QAM chain

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import reference  # noqa: E402
import toptest  # noqa: E402

if __name__ == "__main__":
    toptest.check_chain(sys.argv[1:], reference=reference.chain_ber, recentre=True)
