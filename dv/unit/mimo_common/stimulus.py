"""Stimulus and expected-value files for the equalizer testbench."""

import os

import numpy as np

DEFAULTS = dict(valid=0, dp_reset=0, tap_reset=0, update_enable=1, rde_enable=0, tap_filter=0,
                tap_index=0, counter_clear=0, fsync=0, mode=0, mu_cma=8, mu_rde=10,
                window_log2=8, threshold=192, reseed=0, in_beat=0, out_beat=0, commit=0,
                commit_immediate=0, commit_beat=0, track=0, mu_qam=10, ring_valid=1,
                ring_offset=0, recentre=0)
FIELDS = list(DEFAULTS)
ACC_WIDTH = 28


def pack(values, width):
    """Pack [pol][index][re, im] into one hex number, element [0][0] lowest."""
    mask = (1 << width) - 1
    word = 0
    shift = 0
    for pol in range(values.shape[0]):
        for index in range(values.shape[1]):
            element = ((int(values[pol, index, 0]) & mask) << width) | (int(values[pol, index, 1]) & mask)
            word |= element << shift
            shift += 2 * width
    return format(word, "x")


def unpack(text, pols, count, width):
    word = int(text, 16)
    mask = (1 << width) - 1
    out = np.zeros((pols, count, 2), dtype=np.int64)
    shift = 0
    for pol in range(pols):
        for index in range(count):
            element = (word >> shift) & ((1 << (2 * width)) - 1)
            re = (element >> width) & mask
            im = element & mask
            out[pol, index, 0] = re - (1 << width) if re >> (width - 1) else re
            out[pol, index, 1] = im - (1 << width) if im >> (width - 1) else im
            shift += 2 * width
    return out


class Writer:
    def __init__(self, out_dir, symbols_per_beat):
        os.makedirs(out_dir, exist_ok=True)
        self.dir = out_dir
        self.p = symbols_per_beat
        self.lines = []
        self.outputs = []
        self.status = []
        self.presets = []

    def cycle(self, samples=None, **fields):
        row = dict(DEFAULTS)
        row.update(fields)
        if samples is None:
            row["valid"] = 0
            hexword = "0"
        else:
            row["valid"] = 1
            hexword = pack(samples, 10)
        self.lines.append(" ".join(str(int(row[name])) for name in FIELDS) + " " + hexword)
        return len(self.lines) - 1

    def output(self, tag, symbols):
        self.outputs.append(f"{tag} {pack(symbols, 12)}")

    def check(self, cycle, kind, value):
        self.status.append((cycle, kind, value))

    def preset(self, cycle, acc):
        self.presets.append(f"{cycle} {pack_accumulators(acc)}")

    def write(self):
        with open(os.path.join(self.dir, "stim.txt"), "w") as handle:
            handle.write(f"{len(self.lines)}\n")
            handle.write("\n".join(self.lines) + "\n")
        with open(os.path.join(self.dir, "expect_out.txt"), "w") as handle:
            handle.write("".join(line + "\n" for line in self.outputs))
        with open(os.path.join(self.dir, "expect_status.txt"), "w") as handle:
            for cycle, kind, value in sorted(self.status, key=lambda item: item[0]):
                handle.write(f"{cycle} {kind} {value & 0xFFFFFF:x}\n")

        # Leave no preset file behind for a test without presets
        preset_path = os.path.join(self.dir, "preset.txt")
        if self.presets:
            with open(preset_path, "w") as handle:
                handle.write("".join(line + "\n" for line in self.presets))
        elif os.path.exists(preset_path):
            os.remove(preset_path)


def read_outputs(out_dir, symbols_per_beat):
    beats = []
    with open(os.path.join(out_dir, "out.txt")) as handle:
        for line in handle:
            tag, word = line.split()
            beats.append((int(tag), unpack(word, 2, symbols_per_beat, 12)))
    return beats


def pack_accumulators(acc):
    """Pack [filter][tap][re, im] accumulators into one hex number, element [0][0] lowest."""
    mask = (1 << ACC_WIDTH) - 1
    word = 0
    for filter_index in range(acc.shape[0]):
        for index in range(acc.shape[1]):
            element = ((int(acc[filter_index, index, 0]) & mask) << ACC_WIDTH) \
                | (int(acc[filter_index, index, 1]) & mask)
            word |= element << (2 * ACC_WIDTH * (filter_index * acc.shape[1] + index))
    return format(word, "x")


def tap_word(tap):
    return ((int(tap[0]) & 0xFFF) << 12) | (int(tap[1]) & 0xFFF)
