"""Coefficient banks and the window address decode."""

from dataclasses import dataclass

import numpy as np

from .fixed import sign_extend
from .params import PAIRS, PATHS, sec

COEF_W = sec("COEF_W")
COEF_MASK = (1 << COEF_W) - 1


@dataclass(frozen=True)
class Filter:
    name: str
    offset: int
    stride: int
    rows: int
    receive: bool
    # no shadow bank: the shadow window leaves these offsets unmapped
    live_only: bool = False

    def taps(self, build):
        return {
            "echo": build.echo_taps,
            "next": build.next_taps,
            "fext": build.fext_taps,
            "ffe": build.ffe_taps,
            "dfe": build.dfe_taps,
            "thp": build.thp_taps,
            "tfb": build.thp_taps,
        }[self.name]

    def present(self, build):
        if self.name == "dfe":
            return not build.thp
        if self.name in ("thp", "tfb"):
            return bool(build.thp)
        return True


FILTERS = (
    Filter("echo", sec("OFS_ECHO"), sec("ECHO_TAPS"), PAIRS, True),
    Filter("next", sec("OFS_NEXT"), sec("NEXT_TAPS"), PATHS, True),
    Filter("fext", sec("OFS_FEXT"), sec("FEXT_TAPS"), PATHS, True),
    Filter("ffe", sec("OFS_FFE"), sec("FFE_TAPS"), PAIRS, True),
    Filter("dfe", sec("OFS_DFE"), sec("DFE_TAPS"), PAIRS, True),
    Filter("thp", sec("OFS_THP"), sec("THP_TAPS"), PAIRS, False),
    Filter("tfb", sec("OFS_TRAINING"), sec("THP_TAPS"), PAIRS, False, live_only=True),
)
FILTER_BY_NAME = {f.name: f for f in FILTERS}
RECEIVE = tuple(f.name for f in FILTERS if f.receive)


def decode(build, offset, shadow=False):
    """Window offset to (filter name, row, tap), or None where unmapped."""
    for filt in FILTERS:
        if filt.offset <= offset < filt.offset + filt.rows * filt.stride:
            row, tap = divmod(offset - filt.offset, filt.stride)
            if filt.present(build) and tap < filt.taps(build) and not (shadow and filt.live_only):
                return filt.name, row, tap
            return None
    return None


def encode(build, name, row, tap):
    filt = FILTER_BY_NAME[name]
    return filt.offset + row * filt.stride + tap


def lane_mask(byteenable):
    mask = 0
    for lane in range(3):
        if byteenable >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return mask & COEF_MASK


class Bank:
    """One bank of every filter, 18-bit values, with a known flag per word."""

    def __init__(self, build, shadow=False):
        self.build = build
        self.shadow = shadow
        self.values = {}
        self.known = {}
        for filt in FILTERS:
            shape = (filt.rows, filt.taps(build))
            self.values[filt.name] = np.zeros(shape, dtype=np.int64)
            self.known[filt.name] = np.zeros(shape, dtype=bool)

    def read(self, offset):
        where = decode(self.build, offset, self.shadow)
        if where is None:
            return None
        name, row, tap = where
        return int(self.values[name][row, tap])

    def write(self, offset, data, byteenable):
        where = decode(self.build, offset, self.shadow)
        if where is None:
            return False
        name, row, tap = where
        mask = lane_mask(byteenable)
        old = int(self.values[name][row, tap]) & COEF_MASK
        new = (old & ~mask) | (data & mask)
        self.values[name][row, tap] = int(sign_extend(new, COEF_W))
        if mask == COEF_MASK:
            self.known[name][row, tap] = True
        return True

    def forget_word(self, offset):
        name, row, tap = decode(self.build, offset)
        self.known[name][row, tap] = False

    def forget(self, names):
        for name in names:
            self.known[name][...] = False

    def class_known(self, names):
        return all(self.known[n].all() for n in names if FILTER_BY_NAME[n].present(self.build))

    def snapshot(self, names):
        """Frozen copy of the named filters, or None if any word is unknown."""
        if not self.class_known(names):
            return None
        return CoefficientSet({n: self.values[n].copy() for n in names})


class CoefficientSet:
    """Coefficients of one class as seen by the taps."""

    def __init__(self, values):
        self.values = values

    def __getattr__(self, name):
        try:
            return self.values[name]
        except KeyError as error:
            raise AttributeError(name) from error


def swap_names(build, swap_class):
    names = []
    if swap_class & sec("SWAP_RX"):
        names += [n for n in RECEIVE if FILTER_BY_NAME[n].present(build)]
    if swap_class & sec("SWAP_TX") and build.thp:
        names.append("thp")
    return names


def window_words(build, coefficient_sets):
    """(offset, value) for every mapped word of the given {name: array} sets."""
    for name, values in coefficient_sets.items():
        filt = FILTER_BY_NAME[name]
        if not filt.present(build):
            continue
        values = np.asarray(values)
        for row in range(filt.rows):
            for tap in range(filt.taps(build)):
                yield encode(build, name, row, tap), int(values[row, tap])
