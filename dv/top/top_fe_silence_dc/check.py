# Front-end output after a long silence with DC against the front-end model

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import toptest  # noqa: E402

if __name__ == "__main__":
    toptest.load_test_module("top_fe_silence", "check").main(sys.argv[1:])
