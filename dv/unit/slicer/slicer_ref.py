"""Reference of the DFE-build slicer: DFE and short-lag FEXT sums, slicing,
soft value, error, in-place DFE update and the bank swap."""

import bisect
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from params import AGGRESSORS, PAIRS, sec  # noqa: E402

COEF_W = sec("COEF_W")
LIVE_W = sec("LIVE_W")
GUARD_W = sec("GUARD_W")
PROD_W = sec("FB_PROD_W")
SOFT_W = sec("SOFT_W")
ERR_W = sec("ERR_W")
SOFT_SHIFT = sec("SOFT_SHIFT")
SOFT_FRAC = sec("SOFT_FRAC")
TABLE_TAPS = sec("DFE_TABLE_TAPS")
FEXT_FIRST_LAG = sec("FEXT_FIRST_LAG")
FEXT_TABLE_LAGS = sec("FEXT_TABLE_LAGS")
PAM2_HIGH = sec("PAM2_HIGH_IDX")
PAM2_LOW = sec("PAM2_LOW_IDX")
UPDATE_POINT = 20  # binary point of the live coefficient
DITHER_INDEX = 32  # dither word of pair p is updater 32 + p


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


def slice_index(z, pam2):
    if pam2:
        return PAM2_HIGH if z >= 0 else PAM2_LOW
    return min(max((z >> 15) + 8, 0), 15)


def soft_of(z):
    return saturate((z + (1 << (SOFT_SHIFT - 1))) >> SOFT_SHIFT, SOFT_W)


def error_of(soft, level):
    return saturate(soft - level * (1 << SOFT_FRAC), ERR_W)


def odd_multiples(coef):
    return [coef * (2 * m + 1) for m in range(8)]


def dither_seed(index):
    return 40503 * (index + 1) % (1 << 20)


def dither_next(word):
    """Nineteen steps of the x^20 + x^17 + 1 register."""
    for _ in range(19):
        word = ((word << 1) | ((word >> 19 ^ word >> 16) & 1)) & 0xFFFFF
    return word


def dithered(shift):
    return UPDATE_POINT < shift < 31


def update_step(level, shift, negative, rho):
    if shift <= UPDATE_POINT:
        step = level << (UPDATE_POINT - shift)
    else:
        fine = shift - UPDATE_POINT
        step = (level + rho % (1 << fine)) >> fine
    return -step if negative else step


def upper(live):
    """The 18 bits a tap and the coefficient bus see."""
    return live >> GUARD_W


class PairBank:
    """Live coefficient versions of one pair, grouped by swap epoch.

    Epoch e holds for decisions n >= start. Inside an epoch each update makes
    a new version, usable by a tail tap from its visible cycle on and by a
    table tap one cycle later. Live values are None where unknown."""

    def __init__(self, taps, pair):
        self.taps = taps
        self.epochs = [{"start": 0, "cycles": [-1], "values": [[None] * taps]}]
        self.shadow = [None] * taps
        self.dither = dither_seed(DITHER_INDEX + pair)

    def current(self):
        return self.epochs[-1]["values"][-1]

    def coefficient(self, n, tap, use_cycle):
        """18-bit coefficient of tap (1-based) for decision n."""
        epoch = self.epochs[0]
        for candidate in self.epochs:
            if candidate["start"] <= n:
                epoch = candidate
        lag = 1 if tap <= TABLE_TAPS else 0
        at = bisect.bisect_right(epoch["cycles"], use_cycle - lag) - 1
        live = epoch["values"][max(at, 0)][tap - 1]
        return None if live is None else upper(live)

    def update(self, cycle, steps):
        """In-place update in cycle, visible from cycle + 1. Returns clipped."""
        values = []
        clipped = False
        for live, step in zip(self.current(), steps):
            if live is None or step is None:
                values.append(None)
                continue
            value, clip = saturate(live + step, LIVE_W)
            values.append(value)
            clipped |= clip
        epoch = self.epochs[-1]
        epoch["cycles"].append(cycle + 1)
        epoch["values"].append(values)
        return clipped

    def clear(self, cycle):
        """Initialization at the end of cycle: every live tap and guard bit zero."""
        epoch = self.epochs[-1]
        epoch["cycles"].append(cycle + 1)
        epoch["values"].append([0] * self.taps)

    def write(self, tap, data, mask):
        old = self.shadow[tap]
        if old is None and mask != 0b111:
            self.shadow[tap] = None
            return
        raw = (old or 0) & ((1 << COEF_W) - 1)
        for lane, (low, high) in enumerate(((0, 8), (8, 16), (16, COEF_W))):
            if mask >> lane & 1:
                bits = ((1 << (high - low)) - 1) << low
                raw = (raw & ~bits) | (data & bits)
        self.shadow[tap] = wrap(raw, COEF_W)

    def swap(self, start):
        old = self.current()
        new = [None if c is None else c << GUARD_W for c in self.shadow]
        self.shadow = [None if c is None else upper(c) for c in old]
        self.epochs.append({"start": start, "cycles": [-1], "values": [new]})


class SlicerRef:
    """Decisions of all four pairs in symbol order.

    use_cycles(n) gives, for decision n, the cycle in which each tap's term
    is formed, as a function of tap. fext(n) gives the FEXT coefficients
    X[p][s][l - 2] of lags 2 to 4 for decision n."""

    def __init__(self, taps, pam2):
        self.taps = taps
        self.pam2 = pam2
        self.banks = [PairBank(taps, p) for p in range(PAIRS)]
        self.levels = [[] for _ in range(PAIRS)]
        self.origin = 0

    def reset_dither(self):
        for p, bank in enumerate(self.banks):
            bank.dither = dither_seed(DITHER_INDEX + p)

    def restart(self, n):
        """Reset clears the histories: decisions before n read as level 0."""
        self.origin = n

    def past(self, pair, n):
        return self.levels[pair][n] if n >= self.origin else 0

    def decide(self, n, y, fext_tail, fext, use_cycle, unknown=False, held=False):
        """Decision n from y, the FEXT tail and the FEXT short-lag
        coefficients. Returns per pair (index, soft, error, clipped, known).
        An unknown decision is one the hardware need not match. A held one
        is sliced as usual, but its level and so its error and its place in
        the history are those of level 0."""
        results = []
        for p in range(PAIRS):
            z = y[p] - fext_tail[p]
            known = not unknown
            for tap in range(1, self.taps + 1):
                coef = self.banks[p].coefficient(n, tap, use_cycle(n, tap))
                if coef == 0:
                    continue
                level = self.past(p, n - tap)
                if coef is None or level is None:
                    known = False
                    continue
                z -= coef * level
            for s, q in enumerate(AGGRESSORS[p]):
                for lag in range(FEXT_FIRST_LAG, FEXT_FIRST_LAG + FEXT_TABLE_LAGS):
                    coef = fext[p][s][lag - FEXT_FIRST_LAG]
                    level = self.past(q, n - lag)
                    if coef == 0:
                        continue
                    if level is None:
                        known = False
                        continue
                    z -= coef * level
            results.append((z, known))
        out = []
        for p, (z, known) in enumerate(results):
            index = slice_index(z, self.pam2)
            level = 0 if held else level_of(index)
            soft, soft_clip = soft_of(z)
            error, error_clip = error_of(soft, level)
            self.levels[p].append(level if known or held else None)
            out.append((index, soft, error, soft_clip or error_clip, known))
        return out

    def update(self, n, pair, cycle, shift, negative):
        """Every tap of one update takes the same dither word."""
        bank = self.banks[pair]
        steps = []
        for tap in range(1, self.taps + 1):
            level = self.past(pair, n - tap)
            steps.append(None if level is None else update_step(level, shift, negative, bank.dither))
        if dithered(shift):
            bank.dither = dither_next(bank.dither)
        return bank.update(cycle, steps)
