"""Two's complement helpers shared by the bit-accurate model."""

import numpy as np


def as_int(value):
    return np.asarray(value, dtype=np.int64)


def clip(value, low, high):
    """np.clip without its per-call overhead, which dominates on the short rows of one beat."""
    return np.minimum(np.maximum(value, low), high)


def sat(value, width):
    """Clip to a signed width; also returns where it clipped."""
    value = as_int(value)
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return clip(value, low, high), (value < low) | (value > high)


def round_shift(value, shift):
    """Round half up, then shift right arithmetically."""
    return (as_int(value) + (1 << (shift - 1))) >> shift


def wrap(value, width):
    half = 1 << (width - 1)
    return ((as_int(value) + half) & ((1 << width) - 1)) - half


def wrap_int(value, width):
    """wrap() for one plain int."""
    half = 1 << (width - 1)
    return ((value + half) & ((1 << width) - 1)) - half


def sign_extend(value, width):
    return wrap(value, width)


def pack(values, width):
    """Pack per-pair values (last axis) into words, pair p at [width*p +: width]."""
    values = np.asarray(values, dtype=np.int64)
    mask = (1 << width) - 1
    if values.ndim == 1:
        return sum((int(v) & mask) << (width * p) for p, v in enumerate(values))
    return [pack(row, width) for row in values]


def unpack(word, width, count, signed=True):
    mask = (1 << width) - 1
    values = [(int(word) >> (width * p)) & mask for p in range(count)]
    if signed:
        values = [v - (1 << width) if v >> (width - 1) else v for v in values]
    return values
