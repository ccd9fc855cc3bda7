"""Dither words of the updaters and the dithered step."""

import numpy as np

from .params import PAIRS, PATHS

WIDTH = 20
MASK = (1 << WIDTH) - 1
STEPS_PER_USE = 19
SEED = 40503

# updater index i of each word
ECHO_BASE = 0
NEXT_BASE = ECHO_BASE + PAIRS
FEXT_BASE = NEXT_BASE + PATHS
FFE_BASE = FEXT_BASE + PATHS
DFE_BASE = FFE_BASE + PAIRS
TFB_BASE = DFE_BASE + PAIRS
WORDS = TFB_BASE + PAIRS
BASE = {"echo": ECHO_BASE, "next": NEXT_BASE, "fext": FEXT_BASE, "ffe": FFE_BASE, "dfe": DFE_BASE,
        "tfb": TFB_BASE}


def lfsr_step(word):
    return ((word << 1) | ((word >> 19 ^ word >> 16) & 1)) & MASK


def _advance_one(word):
    for _ in range(STEPS_PER_USE):
        word = lfsr_step(word)
    return word


# The register is linear over GF(2), so the steps of one use split into two table lookups.
_LOW = np.array([_advance_one(w) for w in range(1 << 10)], dtype=np.int64)
_HIGH = np.array([_advance_one(w << 10) for w in range(1 << 10)], dtype=np.int64)


_LOW_WORDS = _LOW.tolist()
_HIGH_WORDS = _HIGH.tolist()


def advance_word(word):
    return _LOW_WORDS[word & 1023] ^ _HIGH_WORDS[word >> 10]


def seeds():
    return np.array([(SEED * (i + 1)) & MASK for i in range(WORDS)], dtype=np.int64)


def advance(words):
    return _LOW[words & 1023] ^ _HIGH[words >> 10]


def step(x, shift, p_bits, rho):
    """Δ(x) for regressors x, shift s and dither words rho (broadcast against x)."""
    x = np.asarray(x, dtype=np.int64)
    if shift <= p_bits:
        return x << (p_bits - shift)
    drop = shift - p_bits
    return (x + (np.asarray(rho, dtype=np.int64) & ((1 << drop) - 1))) >> drop


def step_values(values, shift, p_bits, rho):
    """step() of one plain int per updater, each with its own word."""
    if shift <= p_bits:
        return [value << (p_bits - shift) for value in values]
    drop = shift - p_bits
    mask = (1 << drop) - 1
    return [(value + (word & mask)) >> drop for value, word in zip(values, rho)]
