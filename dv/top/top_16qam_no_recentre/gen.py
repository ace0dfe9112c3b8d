# Stimulus for the DP-16QAM chain with the re-centre off

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import reference  # noqa: E402
import toptest  # noqa: E402

SUPERFRAMES = 14

# The CMA step ends within this many beats in the model
CMA_END_BEATS = 3000

# Use case 1's channel at 20 dB, with a dispersion that the overlap-save block holds at P = 16
LINK = channel.Channel(
    mode="16qam",
    cd_ps_nm=100.0,
    dgd_ps=50.0,
    pdl_db=1.5,
    sop="random",
    freq_offset_hz=2.5e9,
    linewidth_hz=500e3,
    snr_db=20.0,
    adc_rms=32.0,
)

SETTINGS = {"lock_beats": 5000, "watchdog_cycles": 80000, "fe_gain": 512, "recentre_enable": 0}


def main(argv):
    out, adc, _ = toptest.generate(argv, LINK, SUPERFRAMES, SETTINGS)

    # Check that the re-centre would move the taps on this file
    symbols = toptest.options(argv).symbols_per_beat
    chain = reference.run_chain(adc[:, :CMA_END_BEATS * 2 * symbols], symbols, LINK.cd_ps_nm,
                                LINK.mode, fe_gain=SETTINGS["fe_gain"])
    shifts = chain.equalizer.shifts
    print("gen: with recentre_enable set, the model's re-centres in the first %d beats: %d, "
          "shifts %+d and %+d" % (CMA_END_BEATS, chain.equalizer.recentres, *shifts))
    if chain.equalizer.recentres != 1 or shifts == [0, 0]:
        sys.exit("gen: the model's re-centre moves no output on this file, so clearing "
                 "recentre_enable would change nothing")


if __name__ == "__main__":
    main(sys.argv[1:])
