# ------------------------------------------------------------------------------
# samples.py  Front-end sample file format
# ------------------------------------------------------------------------------

import numpy as np

SLOT_RATE_HZ = 16.368e6

I_SIGN = 1 << 0
I_MAG = 1 << 1
Q_SIGN = 1 << 2
Q_MAG = 1 << 3
VALID = 1 << 4
FIELD_MASK = I_SIGN | I_MAG | Q_SIGN | Q_MAG | VALID


# ------------------------------------------------------------------------------
# Packing
# ------------------------------------------------------------------------------

def _component_bits(value):
    value = np.asarray(value)
    if np.any((np.abs(value) != 1) & (np.abs(value) != 3)):
        raise ValueError("sample values must be +-1 or +-3")
    sign = (value < 0).astype(np.uint8)
    magnitude = (np.abs(value) == 3).astype(np.uint8)
    return sign, magnitude


def pack(i_value, q_value, valid=None):
    """Signed values (+-1, +-3) to slot bytes."""
    i_sign, i_mag = _component_bits(i_value)
    q_sign, q_mag = _component_bits(q_value)
    out = i_sign | (i_mag << 1) | (q_sign << 2) | (q_mag << 3)
    if valid is None:
        out |= VALID
    else:
        out |= np.asarray(valid, dtype=np.uint8).astype(bool).astype(np.uint8) << 4
    return out.astype(np.uint8)


def pack_bits(i_sign, i_mag, q_sign, q_mag, valid):
    return (
        (np.asarray(i_sign, dtype=np.uint8) & 1)
        | ((np.asarray(i_mag, dtype=np.uint8) & 1) << 1)
        | ((np.asarray(q_sign, dtype=np.uint8) & 1) << 2)
        | ((np.asarray(q_mag, dtype=np.uint8) & 1) << 3)
        | ((np.asarray(valid, dtype=np.uint8) & 1) << 4)
    ).astype(np.uint8)


def fields(slots):
    slots = np.asarray(slots, dtype=np.uint8)
    return {
        "i_sign": slots & 1,
        "i_mag": (slots >> 1) & 1,
        "q_sign": (slots >> 2) & 1,
        "q_mag": (slots >> 3) & 1,
        "valid": (slots >> 4) & 1,
    }


def values(slots, zero_gaps=False):
    """Slot bytes to signed int8 I, Q and a bool valid array.

    With zero_gaps the I and Q of invalid slots read as 0, as a gap sample.
    """
    slots = np.asarray(slots, dtype=np.uint8)
    i_value = ((1 + 2 * ((slots >> 1) & 1)) * (1 - 2 * (slots & 1))).astype(np.int8)
    q_value = ((1 + 2 * ((slots >> 3) & 1)) * (1 - 2 * ((slots >> 2) & 1))).astype(np.int8)
    valid = ((slots >> 4) & 1).astype(bool)
    if zero_gaps:
        i_value[~valid] = 0
        q_value[~valid] = 0
    return i_value, q_value, valid


def to_one_bit(slots):
    """Clear the magnitude bits, as a 1-bit front end delivers them."""
    return (np.asarray(slots, dtype=np.uint8) & ~np.uint8(I_MAG | Q_MAG)).astype(np.uint8)


# ------------------------------------------------------------------------------
# Files
# ------------------------------------------------------------------------------

def write(path, slots):
    slots = np.asarray(slots, dtype=np.uint8)
    if np.any(slots & ~np.uint8(FIELD_MASK)):
        raise ValueError("slot byte has bits above bit 4")
    slots.tofile(path)


class Writer:
    """Appends slot chunks to one file."""

    def __init__(self, path):
        self.path = path
        self.count = 0
        self._file = open(path, "wb")

    def append(self, slots):
        slots = np.asarray(slots, dtype=np.uint8)
        slots.tofile(self._file)
        self.count += slots.size

    def close(self):
        self._file.close()

    def __enter__(self):
        return self

    def __exit__(self, *exc):
        self.close()


def read(path, start=0, count=None, mmap=False):
    if mmap:
        data = np.memmap(path, dtype=np.uint8, mode="r")
        stop = data.size if count is None else start + count
        return data[start:stop]
    with open(path, "rb") as handle:
        handle.seek(start)
        size = -1 if count is None else count
        return np.fromfile(handle, dtype=np.uint8, count=size)
