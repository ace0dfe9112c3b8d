# Stimulus of the equalizer to LLR chain tests

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import channel  # noqa: E402
import toptest  # noqa: E402

SUPERFRAMES_AT_P16 = 10

# Link of each case
CASES = {
    "rx_chain_plus": dict(mode="qpsk", freq_offset_hz=2.0e9, linewidth_hz=100e3, dgd_ps=3.0),
    "rx_chain_minus": dict(mode="qpsk", freq_offset_hz=-1.5e9, linewidth_hz=500e3, dgd_ps=2.0),
    "rx_chain_qam": dict(mode="16qam", freq_offset_hz=1.0e9, linewidth_hz=300e3, dgd_ps=2.0),
}


def main(name):
    args = toptest.options(sys.argv[1:])
    superframes = SUPERFRAMES_AT_P16 * args.symbols_per_beat // 16
    link = channel.Channel(sop="random", snr_db=20.0, cd_ps_nm=0.0, adc_rms=32.0,
                           **CASES[name])
    beats = superframes * 8192 // args.symbols_per_beat
    toptest.generate(sys.argv[1:], link, superframes,
                     {"watchdog_cycles": beats + 4000, "lock_timeout_beats": 3 * 8192 // args.symbols_per_beat})
