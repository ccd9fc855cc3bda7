"""THP build: the partner's precoded sequence rebuilt from our decisions, and FEXT on it.

Run as a module, it compares the FEXT left by the bit-accurate rebuild with
its floating-point twin, and with two other structures, on one cable's
partner set.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

from .coef import encode
from .fixed import as_int, wrap
from .params import AGGRESSORS, PAIRS, PATHS, Build, sec

THP_W = sec("THP_W")
THP_FRAC = sec("THP_FRAC")
COEF_FRAC = sec("FB_COEF_FRAC")
THP_TAPS = sec("THP_TAPS")
FIRST_LAG = sec("FEXT_FIRST_LAG")
REBUILT_LAG = sec("FEXT_REBUILT_LAG")
SLICE_FRAC = sec("SLICE_FRAC")
FEXT_TAPS = sec("FEXT_TAPS")

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"


def rebuild(unfolded, track, partner_set, first_taps=None):
    """Rebuilt sequence w (Q5.5 codes) and FEXT operand o (Q7.5 codes) for every decision.

    unfolded holds u_q(n) per decision and pair, track marks TRACK decisions
    and partner_set holds Q_q[k-1] (Q4.14 codes), either one set or the set
    each decision uses for taps 2 to 24. first_taps, if given, holds the tap 1
    of each decision. A decision outside TRACK has w = 0 and passes 32 u to
    FEXT."""
    unfolded = as_int(unfolded)
    track = np.asarray(track, dtype=bool)
    count = unfolded.shape[0]
    taps = as_int(partner_set)
    if taps.ndim == 2:
        taps = np.broadcast_to(taps, (count,) + taps.shape)
    history = np.zeros((count + THP_TAPS, PAIRS), dtype=np.int64)
    shift = COEF_FRAC + THP_FRAC
    for n in range(count):
        if not track[n]:
            continue
        used = taps[n].copy()
        if first_taps is not None:
            used[:, 0] = first_taps[n]
        past = history[n:n + THP_TAPS][::-1]
        total = (unfolded[n] << shift) - (used * past.T).sum(axis=1)
        history[n + THP_TAPS] = wrap(total >> COEF_FRAC, THP_W)
    rebuilt = history[THP_TAPS:]
    operand = np.where(track[:, None], rebuilt, unfolded << THP_FRAC)
    return rebuilt, operand


def fext(unfolded, operand, fext_taps):
    """fext_p(n) (Q.14) of every decision from u, the operand o and X_ps[l-2] codes, shape (PATHS, taps).

    Lags 2 and 3 take u exactly, and every product on o from lag 4 is rounded
    from 19 to 14 fraction bits on its own."""
    unfolded = as_int(unfolded)
    operand = as_int(operand)
    taps = as_int(fext_taps)
    count = operand.shape[0]
    result = np.zeros((count, PAIRS), dtype=np.int64)
    half = 1 << (THP_FRAC - 1)
    for path in range(PATHS):
        victim, slot = divmod(path, 3)
        aggressor = AGGRESSORS[victim][slot]
        for index, coef in enumerate(taps[path]):
            lag = FIRST_LAG + index
            if coef == 0 or lag >= count:
                continue
            if lag < REBUILT_LAG:
                products = int(coef) * unfolded[:count - lag, aggressor]
            else:
                products = (int(coef) * operand[:count - lag, aggressor] + half) >> THP_FRAC
            result[lag:, victim] += products
    return result


# Floating-point twin
#
# The partner truncates v to Q5.5 before its modulo, so a rebuild in real
# numbers lands some values on the wrong side of a fold and is then off by 32.
# The twin therefore rebuilds with the partner's own arithmetic, and only its
# FEXT products and adaptation are real-valued.

def fext_float(regressors, fext_taps, first=FIRST_LAG):
    """fext_p(n) in level units from one regressor per lag, regressors[lag] (decisions x pairs)
    in level units, and real-valued taps by lag from first."""
    count = regressors[first].shape[0]
    result = np.zeros((count, PAIRS))
    for path in range(PATHS):
        victim, slot = divmod(path, 3)
        aggressor = AGGRESSORS[victim][slot]
        for index, coef in enumerate(fext_taps[path]):
            lag = first + index
            if lag < count:
                result[lag:, victim] += coef * regressors[lag][:count - lag, aggressor]
    return result


# Residual study

def read_partner(path):
    taps = np.zeros((PAIRS, THP_TAPS), dtype=np.int64)
    for line in Path(path).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            pair, tap, code = (int(word) for word in line.split())
            taps[pair, tap - 1] = code
    return taps


def read_fext(path, build):
    """FEXT responses in level units by lag from 0, from a DFE-build set."""
    from .thp_cases import read_words

    _, words = read_words(path)
    first = sec("FEXT_FIRST_LAG")
    response = np.zeros((PATHS, FIRST_LAG + FEXT_TAPS))
    for path in range(PATHS):
        for index in range(build.fext_taps):
            lag = first + index
            if lag < response.shape[1]:
                response[path, lag] = words[encode(build, "fext", path, index)] / (1 << COEF_FRAC)
    return response


def precode_float(levels, taps):
    """The partner's line signal v and the unfolded sequence u = a + 32 k, from the bit-accurate precoder."""
    from .thp_cases import precode

    values = np.zeros(levels.shape, dtype=np.int64)
    counts = np.zeros(levels.shape, dtype=np.int64)
    for q in range(PAIRS):
        values[:, q], counts[:, q] = precode(levels[:, q], taps[q])
    return values, levels + 32 * counts


def coupled(line, response):
    """FEXT seen at each victim: sum over aggressors of response * line, all lags."""
    count = line.shape[0]
    result = np.zeros((count, PAIRS))
    for path in range(PATHS):
        victim, slot = divmod(path, 3)
        result[:, victim] += np.convolve(line[:, AGGRESSORS[victim][slot]], response[path])[:count]
    return result


def least_squares(regressors, target, first, skip):
    """Real-valued FEXT taps by lag from first that best cancel target, per path."""
    count = target.shape[0]
    taps = np.zeros((PATHS, FEXT_TAPS))
    for victim in range(PAIRS):
        columns = []
        for q in AGGRESSORS[victim]:
            for lag in range(first, first + FEXT_TAPS):
                column = np.zeros(count)
                column[lag:] = regressors[lag][:count - lag, q]
                columns.append(column)
        solution, *_ = np.linalg.lstsq(np.array(columns).T[skip:], target[skip:, victim], rcond=None)
        taps[3 * victim:3 * victim + 3] = solution.reshape(3, FEXT_TAPS)
    return taps


def power_db(values, reference):
    return 10.0 * np.log10(np.mean(values ** 2) / np.mean(reference ** 2))


def study(cable="long", rate=400, beats=6000, seed=11, out=sys.stdout):
    """FEXT left by the least-squares set of each structure, in dB below the FEXT of one cable."""
    build = Build(thp=1)
    partner = read_partner(CASES / f"partner_thp_{cable}_{rate}.txt")
    response = read_fext(CASES / f"coef_{cable}_{rate}.txt", build)
    levels = 2 * np.random.default_rng(seed).integers(0, 16, size=(beats, PAIRS)) - 15
    line, unfolded = precode_float(levels, partner)
    target = coupled(line / (1 << THP_FRAC), response)
    skip = THP_TAPS + REBUILT_LAG + FEXT_TAPS
    rebuilt, operand = rebuild(unfolded, np.ones(beats, dtype=bool), partner)
    exact = bool(np.array_equal(rebuilt, line))

    # Set of each structure from the twin, then the bit-accurate term with that set in codes
    real_u = unfolded.astype(float)
    real_w = operand / (1 << THP_FRAC)
    lags = range(FIRST_LAG, FIRST_LAG + FEXT_TAPS)
    late = range(REBUILT_LAG, REBUILT_LAG + FEXT_TAPS)
    mixed = {lag: (real_u if lag < REBUILT_LAG else real_w) for lag in lags}
    structures = {
        "rebuilt from lag 4": (mixed, FIRST_LAG),
        "u at every lag": ({lag: real_u for lag in lags}, FIRST_LAG),
        "w from lag 4 only": ({lag: real_w for lag in late}, REBUILT_LAG),
    }
    rows = {}
    measured = slice(skip, beats)
    for name, (regressors, first) in structures.items():
        taps = least_squares(regressors, target, first, skip)
        rows[name] = power_db((target - fext_float(regressors, taps, first))[measured], target[measured])
    taps = least_squares(mixed, target, FIRST_LAG, skip)
    codes = np.round(taps * (1 << COEF_FRAC)).astype(np.int64)
    fixed_term = fext(unfolded, operand, codes) / (1 << SLICE_FRAC)
    exact_term = fext_float(mixed, codes / (1 << COEF_FRAC))
    rows["rebuilt, bit-accurate"] = power_db((target - fixed_term)[measured], target[measured])
    rounding = float(np.abs(fixed_term - exact_term).max() * (1 << (SLICE_FRAC + 1)))

    wraps = float(np.mean(unfolded != levels))
    print(f"cable {cable} {rate} MBd, partner tap 1 up to {partner[:, 0].max() / (1 << COEF_FRAC):.2f}, "
          f"{wraps:.1%} of aggressor symbols wrapped, {beats} decisions", file=out)
    print(f"  rebuilt w equals the partner's v: {'yes' if exact else 'no'}", file=out)
    print(f"  largest rounding of a FEXT term: {rounding:.1f} half LSBs (bound {3 * FEXT_TAPS})", file=out)
    print("  FEXT left by the least-squares set, dB below the FEXT:", file=out)
    for name, value in rows.items():
        print(f"    {name:24s} {value:8.1f}", file=out)
    return rows, exact, wraps, rounding


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cable", default="long")
    parser.add_argument("--rate", type=int, default=400)
    parser.add_argument("--min-wraps", type=float, default=0.3)
    args = parser.parse_args(argv)
    rows, exact, wraps, rounding = study(args.cable, args.rate)
    fixed = rows["rebuilt, bit-accurate"]
    twin = rows["rebuilt from lag 4"]
    failures = []
    if not exact:
        failures.append("the rebuild does not reproduce the partner's v")
    if wraps < args.min_wraps:
        failures.append(f"only {wraps:.1%} of the aggressor symbols wrap")
    if rounding > 3 * FEXT_TAPS:
        failures.append("a FEXT term is off by more than half an LSB per product")
    if abs(fixed - twin) > 0.5:
        failures.append(f"the bit-accurate residual is {fixed - twin:+.1f} dB from the twin's")
    if rows["w from lag 4 only"] < twin + 10.0:
        failures.append("dropping lags 2 and 3 costs less than 10 dB, so the tables on u are not needed")
    for failure in failures:
        print(f"FAIL {failure}")
    if not failures:
        print("PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
