# Register accesses derived from the register map

import argparse
import pathlib
import re

import numpy as np

DOC = pathlib.Path(__file__).resolve().parents[3] / "doc" / "interface.rst"

OKAY = 0
SLVERR = 2

# Fields live after reset
LIVE_AFTER_RESET = {("STATUS", "step"), ("SEQ_OUTPUTS", "controls"), ("SEQ_CD", "cd_ps_nm"),
                    ("CDC_STATUS", "cd_active"), ("CDC_STATUS", "coef_busy")}

# Legal field ranges
LEGAL = {
    ("CD_FIXED", "cd_ps_nm"): (-2600, 2600),
    ("SEQ_CONTROL", "relock_step"): (1, 5),
    ("INTEGRATE_BEATS", "beats"): (1, 65535),
    ("COMMIT_HOLD", "superframes"): (1, 255),
    ("MON_CAPTURE", "capture_tap"): (0, 4),
    ("MON_CAPTURE", "capture_beats"): (1, 64),
    ("MON_HIST_CONTROL", "hist_source"): (0, 1),
}

# Refused field values
REFUSED = [
    ("CD_FIXED", "cd_ps_nm", 2601), ("CD_FIXED", "cd_ps_nm", -2601),
    ("CD_FIXED", "cd_ps_nm", 32767), ("SEQ_CONTROL", "relock_step", 0),
    ("SEQ_CONTROL", "relock_step", 6), ("SEQ_CONTROL", "relock_step", 7),
    ("INTEGRATE_BEATS", "beats", 0), ("COMMIT_HOLD", "superframes", 0),
    ("MON_CAPTURE", "capture_tap", 5),
    ("MON_CAPTURE", "capture_tap", 7), ("MON_CAPTURE", "capture_beats", 0),
    ("MON_CAPTURE", "capture_beats", 65), ("MON_HIST_CONTROL", "hist_source", 2),
    ("MON_HIST_CONTROL", "hist_source", 3),
]

UNMAPPED = [0x0034, 0x003C, 0x00A0, 0x0114, 0x0214, 0x031C, 0x0420, 0x050C, 0x0604,
            0x0718, 0x0804, 0x0920, 0x0FFC, 0x3000, 0x8000, 0xFFFC]


def parse_rows(text):
    """Rows of the seven-column register tables."""
    rows, row, cell = [], None, None
    for line in text.splitlines():
        match = re.match(r"^   \* - (.*)$", line)
        if match:
            if row is not None:
                rows.append(row)
            row = [match.group(1).strip()]
            continue
        match = re.match(r"^     - (.*)$", line)
        if match and row is not None:
            row.append(match.group(1).strip())
            continue
        if row is not None and line.startswith("       ") and line.strip():
            row[-1] += " " + line.strip()
            continue
        if row is not None and not line.strip():
            continue
        if row is not None:
            rows.append(row)
            row = None
    if row is not None:
        rows.append(row)
    return [r for r in rows if len(r) == 7 and re.match(r"^0x[0-9A-Fa-f]{4}$", r[0])]


def parse_reset(text, symbols):
    text = text.strip("`")
    if text == "P":
        return symbols
    if text.startswith("0x"):
        return int(text, 16)
    return int(text.replace(",", ""))


class Field:
    def __init__(self, register, name, bits, access, reset):
        self.register = register
        self.name = name
        high, _, low = bits.partition(":")
        self.high = int(high)
        self.low = int(low) if low else self.high
        self.width = self.high - self.low + 1
        self.access = access
        self.reset = reset

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.low

    def place(self, value):
        return (value & ((1 << self.width) - 1)) << self.low


def registers(symbols):
    rows = parse_rows(DOC.read_text())
    table = {}
    for address, register, bits, name, access, reset, _ in rows:
        address = int(address, 16)
        name = name.strip("`")
        if register == "FE_SKEW_TAP":
            for lane in range(4):
                for tap in range(8):
                    field = Field("FE_SKEW_TAP", "tap", bits, access, 256 if tap == 3 else 0)
                    table.setdefault(address + 32 * lane + 4 * tap, []).append(field)
            continue
        table.setdefault(address, []).append(Field(register, name, bits, access,
                                                   parse_reset(reset, symbols)))
    return table


def legal_value(field, rng):
    low, high = LEGAL.get((field.register, field.name), (0, (1 << field.width) - 1))
    if (field.register, field.name) in LEGAL:
        return int(rng.integers(low, high + 1))
    return int(rng.integers(0, 1 << field.width))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols-per-beat", type=int, default=16)
    options = parser.parse_args()
    out = pathlib.Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(options.seed)
    table = registers(options.symbols_per_beat)
    if len(table) < 60:
        raise SystemExit("gen: only %d registers parsed from the register map" % len(table))

    ops = []

    def read(address, mask, expected, resp, note):
        ops.append("R %04x %08x %08x %d %s" % (address, mask, expected & 0xFFFFFFFF, resp, note))

    def write(address, data, strobe, resp, note):
        ops.append("W %04x %08x %x %d %s" % (address, data & 0xFFFFFFFF, strobe, resp, note))

    # Read reset values
    for address, fields in sorted(table.items()):
        name = fields[0].register
        mask = 0xFFFFFFFF
        expected = 0
        for field in fields:
            expected |= field.place(field.reset)
            if (field.register, field.name) in LIVE_AFTER_RESET:
                mask &= ~field.mask
        read(address, mask, expected, OKAY, "reset:" + name)

    # Test access types
    for address, fields in sorted(table.items()):
        name = fields[0].register
        kinds = {field.access for field in fields}
        if kinds == {"RO"}:
            write(address, 0xFFFFFFFF, 0xF, SLVERR, "ro-write:" + name)
            mask = 0xFFFFFFFF
            for field in fields:
                if (field.register, field.name) in LIVE_AFTER_RESET:
                    mask &= ~field.mask
            expected = sum(field.place(field.reset) for field in fields)
            read(address, mask, expected, OKAY, "ro-unchanged:" + name)
            continue
        if name in ("COMMAND", "MON_COMMAND"):
            write(address, 0, 0xF, OKAY, "wo-zero:" + name)
            read(address, 0xFFFFFFFF, 0, OKAY, "wo-reads-zero:" + name)
            continue
        if name == "IRQ_STATUS":
            write(address, 0xFFFFFFFF, 0xF, OKAY, "w1c:" + name)
            read(address, 0xFFFFFFFF, 0, OKAY, "w1c-clear:" + name)
            continue

        # Write and read back fields
        data = 0
        expected = 0
        mask = 0xFFFFFFFF
        for field in fields:
            if field.access in ("RW", "RW-S"):
                if name == "CONTROL":
                    value = 0
                else:
                    value = legal_value(field, rng)
                data |= field.place(value)
                expected |= field.place(value)
            else:
                mask &= ~field.mask
        reserved = 0xFFFFFFFF & ~sum(field.mask for field in fields)
        write(address, data | reserved, 0xF, OKAY, "rw:" + name)
        read(address, mask, expected, OKAY, "rw-readback:" + name)

        # Check byte strobes
        if name not in ("CONTROL",):
            changed = 0
            for field in fields:
                if field.access in ("RW", "RW-S") and field.low < 8:
                    changed |= field.place(legal_value(field, rng)) & 0xFF
            low_byte = (expected & ~0xFF) | changed
            if all(LEGAL.get((f.register, f.name)) is None or
                   LEGAL[(f.register, f.name)][0] <= signed_field(f, low_byte) <= LEGAL[(f.register, f.name)][1]
                   for f in fields if f.access in ("RW", "RW-S")):
                write(address, changed | 0xFFFFFF00, 0x1, OKAY, "strobe:" + name)
                read(address, mask, low_byte, OKAY, "strobe-readback:" + name)
                expected = low_byte

        # Check refused values
        for register, field_name, value in REFUSED:
            if register != name:
                continue
            field = next(f for f in fields if f.name == field_name)
            attempt = (expected & ~field.mask) | field.place(value)
            write(address, attempt, 0xF, SLVERR, "refused:%s.%s=%d" % (name, field_name, value))
            read(address, mask, expected, OKAY, "refused-unchanged:" + name)

        # Restore the reset value
        reset = sum(field.place(field.reset) for field in fields
                    if field.access in ("RW", "RW-S"))
        write(address, reset, 0xF, OKAY, "restore:" + name)

    # Access unmapped addresses
    for address in UNMAPPED:
        read(address, 0xFFFFFFFF, 0, SLVERR, "unmapped-read")
        write(address, 0x5A5A5A5A, 0xF, SLVERR, "unmapped-write")

    # Clear histogram bins
    for address in (0x1000, 0x1FFC, 0x2000, 0x2FFC):
        write(address, 0, 0xF, OKAY, "hist-clear")
        read(address, 0xFFFFFFFF, 0, OKAY, "hist-read")

    (out / "regs.txt").write_text("\n".join(ops) + "\n")
    print("gen: %d registers, %d accesses" % (len(table), len(ops)))


def signed_field(field, register_value):
    value = (register_value >> field.low) & ((1 << field.width) - 1)
    if (field.register, field.name) == ("CD_FIXED", "cd_ps_nm") and value >= 1 << 15:
        value -= 1 << 16
    return value


if __name__ == "__main__":
    main()
