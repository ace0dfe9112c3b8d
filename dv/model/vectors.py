# Sample and result files shared with the testbench

import json
import pathlib

import numpy as np

LANE_NAMES = ("xi", "xq", "yi", "yq")


def write_adc(path, codes, samples_per_beat):
    """Write lanes (4, samples) as one hex line per beat per lane.

    Lines run beat by beat, XI, XQ, YI, YQ within a beat. Each line holds
    the beat's samples as two hex digits each, the latest sample first, so
    that a packed [Samples-1:0][7:0] vector read with %h has sample 0 in its
    low byte. A partial last beat is dropped. Returns the number of beats.
    """
    beats = codes.shape[1] // samples_per_beat
    raw = codes[:, :beats * samples_per_beat].astype(np.uint8)
    raw = raw.reshape(4, beats, samples_per_beat)[:, :, ::-1]
    with open(path, "w") as handle:
        for beat in range(beats):
            for lane in range(4):
                handle.write(raw[lane, beat].tobytes().hex())
                handle.write("\n")
    return beats


def read_settings(directory):
    """The name and value pairs of a run's settings.txt, values as strings."""
    text = (pathlib.Path(directory) / "settings.txt").read_text()
    return dict(line.split() for line in text.splitlines())


def read_adc(path, samples_per_beat):
    lines = pathlib.Path(path).read_text().split()
    raw = np.array([np.frombuffer(bytes.fromhex(line), dtype=np.int8)[::-1] for line in lines])
    beats = len(lines) // 4
    return raw[:4 * beats].reshape(beats, 4, samples_per_beat).transpose(1, 0, 2).reshape(4, -1)


def read_llr(path, symbols_per_beat):
    """Parse the LLR sink's file into arrays.

    Each line is: cycle, superframe start, mode, data mask in hex, LLR
    vector in hex. The LLR of symbol s, polarization p and bit position b
    sits at bit 6 ((s * 2 + p) * 4 + b) of the vector.
    """
    cycles, starts, modes, masks, llrs = [], [], [], [], []
    count = symbols_per_beat * 2 * 4
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 5:
            raise ValueError("%s:%d: cannot parse '%s'" % (path, number, line))
        cycles.append(int(words[0]))
        starts.append(int(words[1]))
        modes.append(int(words[2]))
        mask = int(words[3], 16)
        masks.append([(mask >> s) & 1 for s in range(symbols_per_beat)])
        vector = int(words[4], 16)
        fields = [(vector >> (6 * index)) & 0x3F for index in range(count)]
        llrs.append(fields)
    llr = np.array(llrs, dtype=np.int16).reshape(-1, symbols_per_beat, 2, 4)
    llr = np.where(llr >= 32, llr - 64, llr)
    return {
        "cycle": np.array(cycles, dtype=np.int64),
        "sf_start": np.array(starts, dtype=np.int8),
        "mode": np.array(modes, dtype=np.int8),
        "mask": np.array(masks, dtype=np.int8),
        "llr": llr,
    }


def read_beat_log(path):
    """Beat index and cycle per line, as the ADC player writes them."""
    data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    return data[:, 0], data[:, 1]


def save_truth(directory, tx, channel, extra=None):
    directory = pathlib.Path(directory)
    arrays = {key: value for key, value in tx.items() if isinstance(value, np.ndarray)}
    np.savez_compressed(directory / "tx.npz", **arrays)
    meta = json.loads(channel.to_json())
    meta.update({key: value for key, value in tx.items() if not isinstance(value, np.ndarray)})
    meta.update(extra or {})
    (directory / "run.json").write_text(json.dumps(meta, indent=1, default=float))


def load_truth(directory):
    directory = pathlib.Path(directory)
    tx = dict(np.load(directory / "tx.npz"))
    meta = json.loads((directory / "run.json").read_text())
    return tx, meta
