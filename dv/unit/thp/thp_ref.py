"""Reference of the THP build: the transmit precoder and the modulo slicer."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from params import AGGRESSORS, PAIRS, PATHS, sec  # noqa: E402,F401

COEF_W = sec("COEF_W")
THP_W = sec("THP_W")
THP_FRAC = sec("THP_FRAC")
COEF_FRAC = sec("FB_COEF_FRAC")
THP_TAPS = sec("THP_TAPS")
SOFT_W = sec("SOFT_W")
SOFT_FRAC = sec("SOFT_FRAC")
SOFT_SHIFT = sec("SOFT_SHIFT")
ERR_W = sec("ERR_W")
SLICE_FRAC = sec("SLICE_FRAC")
PAM2_HIGH = sec("PAM2_HIGH_IDX")
PAM2_LOW = sec("PAM2_LOW_IDX")
COUNT_MAX = sec("FOLD_COUNT_MAX")

# One modulo period (32 levels) and half of it, in slicer units (Q.14)
PERIOD = 32 << SLICE_FRAC
HALF_PERIOD = 16 << SLICE_FRAC


def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def saturate(value, width):
    """Clip to width bits, two's complement. Returns (value, clipped)."""
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    if value > high:
        return high, True
    if value < low:
        return low, True
    return value, False


def level_of(index):
    return 2 * index - 15


# Precoder

def precode(level, taps, past):
    """v = mod32(a - sum P[k-1] v(m-k)), exact in Q5.19, truncated to Q5.5.

    taps[k-1] is tap k and past[k-1] is v(m-k), either of them None where it
    is unknown. A product with a zero factor is zero. Returns None if an
    unknown factor meets a nonzero or unknown one."""
    total = level << (THP_FRAC + COEF_FRAC)
    for coef, value in zip(taps, past):
        if coef == 0 or value == 0:
            continue
        if coef is None or value is None:
            return None
        total -= coef * value
    return wrap(total >> COEF_FRAC, THP_W)


# Modulo slicer

def fold(z):
    """Modulo count k, saturated, and the folded value f = z - 32 k."""
    k = (z + HALF_PERIOD) // PERIOD
    k = max(-COUNT_MAX, min(COUNT_MAX, k))
    return k, z - k * PERIOD


def slice_index(f, pam2):
    if pam2:
        return PAM2_HIGH if f >= 0 else PAM2_LOW
    return min(max((f >> (SLICE_FRAC + 1)) + 8, 0), 15)


def decide(z, pam2):
    """(index, soft, error, u, clipped) of one slicer value z. A PAM2
    decision carries no modulo and is not folded."""
    k, f = (0, z) if pam2 else fold(z)
    index = slice_index(f, pam2)
    a = level_of(index)
    soft, soft_clip = saturate((f + (1 << (SOFT_SHIFT - 1))) >> SOFT_SHIFT, SOFT_W)
    error, error_clip = saturate(soft - a * (1 << SOFT_FRAC), ERR_W)
    return index, soft, error, a + 32 * k, soft_clip or error_clip
