# Arua-PTV register model

import math

import numpy as np

ADDRESS = {
    "ID": 0x00,
    "CTRL": 0x04,
    "GEOM0": 0x08,
    "GEOM1": 0x0C,
    "DETECT0": 0x10,
    "DETECT1": 0x14,
    "LINK0": 0x18,
    "LINK1": 0x1C,
    "IRQ_STATUS": 0x20,
    "IRQ_ENABLE": 0x24,
    "STAT_CLEAR": 0x28,
    "STAT_FRAMES": 0x40,
    "STAT_PEAKS": 0x44,
    "STAT_TRACKS": 0x48,
    "STAT_BORN": 0x4C,
    "STAT_ENDED": 0x50,
    "STAT_DROP_FIFO": 0x54,
    "STAT_DROP_CAP": 0x58,
    "STAT_DROP_LINK": 0x5C,
    "STAT_DROP_TABLE": 0x60,
    "STAT_LATE": 0x64,
    "STAT_INPUT_ERR": 0x68,
    "STAT_DROP_LATE": 0x6C,
    "LINK_CYCLES": 0x70,
    "LINK_SEARCH": 0x74,
    "LINK_COAST": 0x78,
    "LINK_UPDATE": 0x7C,
    "LINK_TRACKS": 0x80,
    "LINK_MAX": 0x84,
    "STAT_ACCT_LOST": 0x88,
}
REGISTER_AT = {address: name for name, address in ADDRESS.items()}

ID_VALUE = 0x41505610
IRQ_BITS = 0x1F
RB_LIMIT = 0x24

# Shadowed fields as (register, lsb, width)
FIELDS = {
    "run": ("CTRL", 0, 1),
    "width": ("GEOM0", 0, 11),
    "height": ("GEOM0", 16, 11),
    "black": ("GEOM1", 0, 10),
    "ref16": ("DETECT0", 0, 1),
    "guard": ("DETECT0", 4, 2),
    "min_amp": ("DETECT0", 16, 10),
    "censor": ("DETECT1", 0, 7),
    "edge": ("DETECT1", 8, 7),
    "k": ("DETECT1", 16, 7),
    "r1": ("LINK0", 0, 7),
    "r2": ("LINK0", 8, 7),
    "rb": ("LINK0", 16, 7),
    "max_cand": ("LINK1", 0, 3),
    "gap": ("LINK1", 8, 2),
}
SHADOWED = ("CTRL", "GEOM0", "GEOM1", "DETECT0", "DETECT1", "LINK0", "LINK1")
FLOAT_FIELDS = ("censor", "edge", "k", "r1", "r2", "rb")

RESET_FIELDS = {
    "run": 0,
    "width": 1280,
    "height": 1024,
    "black": 64,
    "ref16": 1,
    "guard": 2,
    "min_amp": 24,
    "censor": 0x0C,
    "edge": 0x10,
    "k": 0x14,
    "r1": 0x14,
    "r2": 0x0A,
    "rb": 0x22,
    "max_cand": 4,
    "gap": 1,
}

SCALE_LIMIT = (1 << 24) - 1


def fp_parts(code):
    mantissa = code & 7
    exponent = (code >> 3) & 15
    if exponent >= 8:
        exponent -= 16
    return mantissa, exponent


def fp_value(code):
    mantissa, exponent = fp_parts(code)
    return (1 + mantissa / 8) * 2.0**exponent


def fp_encode(value):
    # Refuse inexact values so that a case never programs a factor it did not mean
    if value <= 0:
        raise ValueError(f"factor {value} is not positive")
    exponent = math.floor(math.log2(value))
    mantissa = round((value / 2.0**exponent - 1) * 8)
    if mantissa == 8:
        exponent += 1
        mantissa = 0
    if not -8 <= exponent <= 7 or (1 + mantissa / 8) * 2.0**exponent != value:
        raise ValueError(f"factor {value} has no exact 1.mmm x 2^e code")
    return ((exponent & 15) << 3) | mantissa


def scale(value, code):
    """floor((8 + m) * v * 2^e / 8), saturated at 2^24 - 1; v may be an int array."""
    mantissa, exponent = fp_parts(code)
    product = (8 + mantissa) * np.asarray(value, dtype=np.int64)
    if exponent >= 3:
        product = product << (exponent - 3)
    else:
        product = product >> (3 - exponent)
    result = np.minimum(product, SCALE_LIMIT)
    return int(result) if np.ndim(result) == 0 else result


def radius_sq(code):
    mantissa, exponent = fp_parts(code)
    shift = 2 * exponent + 4
    square = (8 + mantissa) ** 2
    return square << shift if shift >= 0 else square >> -shift


def correct(name, value, max_width=1280, max_height=1024):
    """Apply the write-time correction of one field."""
    if name == "width":
        return min(max(value & ~3, 64), max_width)
    if name == "height":
        return min(max(value, 16), max_height)
    if name == "max_cand":
        return min(max(value, 1), 4)
    if name in ("r1", "r2") and fp_parts(value)[1] > 2:
        return 0x17
    if name == "rb":
        mantissa, exponent = fp_parts(value)
        if exponent > 4 or (exponent == 4 and mantissa > 4):
            return RB_LIMIT
    return value


def register_value(fields, register):
    value = 0
    for name, (owner, lsb, width) in FIELDS.items():
        if owner == register:
            value |= (fields[name] & ((1 << width) - 1)) << lsb
    return value


class RegisterFile:
    """Shadow set of the register block, with the write-time corrections."""

    def __init__(self, max_width=1280, max_height=1024):
        self.max_width = max_width
        self.max_height = max_height
        self.shadow = dict(RESET_FIELDS)
        self.shadow["width"] = max_width
        self.shadow["height"] = max_height
        self.irq_enable = 0

    def write(self, address, data, strobe=0xF):
        """Return the AXI response, 0 OKAY or 2 SLVERR."""
        register = REGISTER_AT.get(address & 0xFC)
        if register is None:
            return 2
        mask = 0
        for byte in range(4):
            if strobe >> byte & 1:
                mask |= 0xFF << (8 * byte)
        if register in SHADOWED:
            merged = (register_value(self.shadow, register) & ~mask) | (data & mask)
            for name, (owner, lsb, width) in FIELDS.items():
                if owner == register:
                    field = (merged >> lsb) & ((1 << width) - 1)
                    self.shadow[name] = correct(name, field, self.max_width, self.max_height)
        elif register == "IRQ_ENABLE":
            self.irq_enable = ((self.irq_enable & ~mask) | (data & mask)) & IRQ_BITS
        return 0

    def read(self, address):
        register = REGISTER_AT.get(address & 0xFC)
        if register is None:
            return 0
        if register == "ID":
            return ID_VALUE
        if register in SHADOWED:
            return register_value(self.shadow, register)
        if register == "IRQ_ENABLE":
            return self.irq_enable
        return 0

    def commit(self):
        return dict(self.shadow)


def writes_for(fields, registers=SHADOWED[1:] + SHADOWED[:1]):
    """Full-register writes (address, data) that program the given field values, CTRL last."""
    return [(ADDRESS[name], register_value(fields, name)) for name in registers]
