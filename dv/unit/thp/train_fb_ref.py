"""Reference of the training feedback filter of the THP build: the dithered
update step, the dither register and one update of a pair's coefficients."""

from thp_ref import COEF_W, saturate, sec

LIVE_W = sec("LIVE_W")
GUARD_W = sec("GUARD_W")
POINT = sec("STEP_P_FB")
TAPS = sec("THP_TAPS")
DITHER_W = 20
DITHER_SEED = 40503
DITHER_INDEX = 36
STOP = 31
NINE = 9


def dither_seed(pair):
    return (DITHER_SEED * (DITHER_INDEX + pair + 1)) % (1 << DITHER_W)


def dither_advance(word):
    """Twenty steps of x^20 + x^17 + 1"""
    for _ in range(20):
        word = ((word << 1) | (((word >> 19) ^ (word >> 16)) & 1)) & ((1 << DITHER_W) - 1)
    return word


def step(x, shift, rho):
    """Delta(x) in live LSBs, rounded with the dither word rho above the point"""
    if shift <= POINT:
        return x << (POINT - shift)
    return (x + (rho % (1 << (shift - POINT)))) >> (shift - POINT)


def coef(live):
    """The 18-bit coefficient the taps and the management port see"""
    return live >> GUARD_W


def update(live, signs, negative, shift, rho):
    """One update of a pair. signs[k-1] is the sign of decision m - k (True
    for -9). Returns (new live list, saturated, new rho)."""
    used = POINT < shift < STOP
    new = []
    saturated = False
    for k in range(TAPS):
        delta = step(-NINE if signs[k] else NINE, shift, rho)
        value, clipped = saturate(live[k] + (-delta if negative else delta), LIVE_W)
        saturated |= clipped
        new.append(value)
    return new, saturated, dither_advance(rho) if used else rho


def nine_times(value):
    return NINE * value


assert COEF_W + GUARD_W == LIVE_W
