"""Canceller step rule: error power, weight accumulator and the quarter-bit shift of each victim pair."""

import numpy as np

from .params import sec

# error power in quarter bits of squared sample LSBs
CANCEL_BIAS = sec("RULE_CANCEL_BIAS")
EQUALIZE_BIAS = sec("RULE_MSE_BIAS")
POWER_MIN = sec("RULE_S_MIN")
POWER_MAX = sec("RULE_S_MAX")

# W_p, capped at W_CAP units of 2^-4
WEIGHT_FRAC = sec("RULE_W_FRAC")
CAP_SHIFT = sec("RULE_CAP_SHIFT")
INCREMENT_BASE = sec("RULE_INC_TOP")
# 2^(-f/4) with 8 fraction bits
POWER_TABLE = (256, 215, 181, 152)
# about 8 * 2^(-f/4)
MANTISSA = (8, 7, 6, 5)
MANTISSA_BITS = sec("RULE_MANTISSA_W")
STOP = sec("STEP_STOP")

REG_STEP_RULE = sec("REG_STEP_RULE")
REG_STEP_OFFSET = sec("REG_STEP_OFFSET")
REG_W_CAP = sec("REG_W_CAP")
OFFSET_W = sec("RULE_OFS_W")
OFFSET_LSB = {"echo": 0, "next": 16}


def lg(value):
    """log2 of a positive integer in quarter bits, from its leading one and the two bits below."""
    lead = value.bit_length() - 1
    return 4 * lead + ((4 * value) >> lead) % 4


def error_power(cancel, residual_average, mse_average, main_tap):
    """S_p from Ares_p in CANCEL, otherwise from M_p less twice the log of the FFE main tap."""
    if cancel:
        if not residual_average:
            return POWER_MIN
        power = lg(residual_average) - CANCEL_BIAS
    else:
        if not mse_average:
            return POWER_MIN
        power = lg(mse_average) - 2 * lg(max(abs(main_tap), 1)) + EQUALIZE_BIAS
    return min(POWER_MAX, max(POWER_MIN, power))


def increment(power):
    """2^(-S/4) in LSBs of W."""
    whole = power >> 2
    return POWER_TABLE[power & 3] << (INCREMENT_BASE - whole)


def accumulate(weight, power, cap):
    return min(weight + increment(power), cap << CAP_SHIFT)


def signed_offset(word, name):
    value = word >> OFFSET_LSB[name] & ((1 << OFFSET_W) - 1)
    return value - (1 << OFFSET_W) if value >> (OFFSET_W - 1) else value


def shift_used(table, power, weight, offset):
    """Quarter-bit shift of one class and pair, or None where the class stops for that pair."""
    if table == STOP:
        return None
    shift = 4 * table
    if weight:
        shift = max(shift, (power >> 1) + lg(weight) - 4 * WEIGHT_FRAC + offset)
    if shift >> 2 >= STOP:
        return None
    return shift


def step(x, shifts, p_bits, rho):
    """Δ of regressors x (taps, columns) for quarter-bit shifts per column, dithered per column."""
    x = np.asarray(x, dtype=np.int64)
    shifts = np.asarray(shifts, dtype=np.int64)
    scaled = x * np.array(MANTISSA, dtype=np.int64)[shifts & 3]
    whole = (shifts >> 2) + MANTISSA_BITS
    up = np.maximum(p_bits - whole, 0)
    drop = np.maximum(whole - p_bits, 0)
    rho = np.asarray(rho, dtype=np.int64) & ((np.int64(1) << drop) - 1)
    return np.where(whole <= p_bits, scaled << up, (scaled + rho) >> drop)


def dithered(shifts, p_bits):
    """Columns whose step uses and advances the dither word."""
    return (np.asarray(shifts) >> 2) + MANTISSA_BITS > p_bits
