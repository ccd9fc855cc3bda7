"""FEXT residual of a THP trace in TRACK against the floating-point twin.

The trace is replayed through the model as dv.model.check does. The twin then
adapts a real-valued FEXT set of the same structure (u at lags 2 and 3, the
rebuilt w from lag 4) at exactly the updates the model made, with the same
shifts, on its own error signs. Both take y and the decisions from the model,
so the two errors differ by their FEXT terms alone.
"""

import argparse
import io
import sys

import numpy as np

from .check import TraceError, build_from, check, read_trace
from .params import AGGRESSORS, PAIRS, PATHS, sec
from .sequencer import TRACK

SLICE_FRAC = sec("SLICE_FRAC")
THP_FRAC = sec("THP_FRAC")
COEF_FRAC = sec("FB_COEF_FRAC")
FIRST_LAG = sec("FEXT_FIRST_LAG")
REBUILT_LAG = sec("FEXT_REBUILT_LAG")
GROUPS = sec("UPDATE_GROUPS")
PATH_VICTIM = np.repeat(np.arange(PAIRS), 3)
PATH_AGGRESSOR = np.array([q for p in range(PAIRS) for q in AGGRESSORS[p]])


def regressors(engine, lags):
    """Regressor of every decision and pair in level units, one array per lag."""
    rows = slice(engine.pad, engine.pad + engine.decisions)
    unfolded = engine.hat[rows].astype(float)
    rebuilt = engine.operand[rows] / (1 << THP_FRAC)
    return {lag: (unfolded if lag < REBUILT_LAG else rebuilt) for lag in lags}


def lagged(values, lag):
    result = np.zeros_like(values)
    result[lag:] = values[:values.shape[0] - lag]
    return result


def fext_term(taps, inputs, lags):
    """sum over aggressors and lags of taps * regressor, per decision and victim."""
    count = next(iter(inputs.values())).shape[0]
    total = np.zeros((count, PAIRS))
    for index, lag in enumerate(lags):
        shifted = lagged(inputs[lag], lag)[:, PATH_AGGRESSOR] * taps[:, index]
        total += shifted.reshape(count, PAIRS, 3).sum(axis=2)
    return total


def twin(engine, lags, target, first):
    """The twin's FEXT term per decision, adapting from zero at decision first.

    target is y less everything but FEXT, minus u, in level units, so the
    twin's error is target minus its FEXT term."""
    rows = slice(engine.pad, engine.pad + engine.decisions)
    unfolded = engine.hat[rows].astype(float)[:, PATH_AGGRESSOR]
    rebuilt = (engine.operand[rows] / (1 << THP_FRAC))[:, PATH_AGGRESSOR]
    lags = np.array(lags)
    short = lags < REBUILT_LAG
    taps = np.zeros((PATHS, len(lags)))
    term = np.zeros(target.shape)
    updates = {m: shift for m, shift in engine.fext_log if m >= first}
    for n in range(max(first, int(lags.max())), target.shape[0]):
        # inputs[path, lag index]
        inputs = np.empty((PATHS, len(lags)))
        inputs[:, short] = unfolded[n - lags[short]].T
        inputs[:, ~short] = rebuilt[n - lags[~short]].T
        term[n] = (taps * inputs).sum(axis=1).reshape(PAIRS, 3).sum(axis=1)
        shift = updates.get(n)
        if shift is None:
            continue
        direction = np.where(target[n] - term[n] >= 0, 1.0, -1.0)[PATH_VICTIM]
        group = slice(n % GROUPS, None, GROUPS)
        taps[:, group] += direction[:, None] * inputs[:, group] * 2.0 ** -shift
    return term


def least_squares_floor(engine, lags, target, window):
    """Per victim: the error power left by the best real FEXT set over window, and the
    mean square of each regressor column."""
    inputs = regressors(engine, lags)
    floors, powers = [], []
    for victim in range(PAIRS):
        columns = [lagged(inputs[lag], lag)[window, q] for q in AGGRESSORS[victim] for lag in lags]
        matrix = np.array(columns).T
        solution, *_ = np.linalg.lstsq(matrix, target[window, victim], rcond=None)
        floors.append(np.mean((target[window, victim] - matrix @ solution) ** 2))
        powers.append(np.mean(matrix ** 2, axis=0))
    return np.array(floors), np.array(powers)


def compare(engine, out=sys.stdout, min_wrapped=0.5, min_term_db=10.0):
    """Prints the figures and returns the list of failures."""
    build = engine.build
    lags = list(range(FIRST_LAG, FIRST_LAG + build.fext_taps))
    count = engine.decisions
    rows = slice(engine.pad, engine.pad + count)
    unfolded = engine.hat[rows].astype(float)
    z = engine.z[:count] / (1 << SLICE_FRAC)
    model_term = (engine.fext_tail[rows] - engine.partial[rows]) / (1 << SLICE_FRAC)
    model_error = z - unfolded
    target = model_error + model_term

    # the last stretch of TRACK, and the twin from the INIT before it
    entry = max(cycle for cycle, state in engine.timeline if state == TRACK)
    leave = min((cycle for cycle, _ in engine.timeline if cycle > entry), default=engine.stop + 1)
    first = max((cycle for cycle in engine.init_entries if cycle < entry), default=engine.start)
    slicer_cycles = np.array(engine.t0[build.ffe_pre:build.ffe_pre + count]) + 10
    inside = (slicer_cycles >= entry) & (slicer_cycles < leave)
    track = np.nonzero(inside & engine.track[rows] & engine.known[:count])[0]
    failures = []
    if len(track) < 4000:
        return [f"only {len(track)} known TRACK decisions, at least 4000 are needed"]
    first_decision = int(np.argmax(slicer_cycles >= first))
    twin_term = twin(engine, lags, target, first_decision)
    twin_error = target - twin_term

    # the second half of TRACK, where both sets have settled
    window = track[len(track) // 2:]
    floor, powers = least_squares_floor(engine, lags, target, window)
    model_power = np.mean(model_error[window] ** 2, axis=0)
    twin_power = np.mean(twin_error[window] ** 2, axis=0)
    fext_power = np.mean(twin_term[window] ** 2, axis=0)
    # tap read at 18 of 24 bits: an error in [0, 2^-14) on every tap, mean square 2^-28 / 3,
    # and every product on o rounded by at most 2^-15
    truncation = powers.sum(axis=1) * 2.0 ** (-2 * COEF_FRAC) / 3
    rounding = (3 * (len(lags) - (REBUILT_LAG - FIRST_LAG)) * 2.0 ** -(SLICE_FRAC + 1)) ** 2
    # a set that adapts can beat the fixed least-squares set over the window, so no excess is 0
    model_excess = np.maximum(model_power - floor, 0.0)
    twin_excess = np.maximum(twin_power - floor, 0.0)
    bound = 2 * twin_excess + 2 * (truncation + rounding)

    tap1 = np.abs(engine.partner_set[0]) / (1 << COEF_FRAC)
    # decisions whose FEXT span holds an aggressor decision with a nonzero partner modulo count
    outside = (np.abs(unfolded) > 15).astype(float)
    spans = sum(lagged(outside, lag)[:, PATH_AGGRESSOR] for lag in lags).reshape(count, PAIRS, 3).sum(axis=2)
    wrapped = float(np.mean(spans[track] > 0))

    def db(value):
        return 10 * np.log10(max(float(value), 1e-30))

    print(f"{len(track)} TRACK decisions, figures over the last {len(window)}; partner tap 1 "
          f"{tap1.min():.2f} to {tap1.max():.2f}, {wrapped:.1%} of TRACK decisions with a wrapped aggressor in the FEXT span", file=out)
    print("pair  FEXT    error model/twin/floor   FEXT residual model/twin/bound  (dB, level^2)", file=out)
    for p in range(PAIRS):
        print(f"  {p}  {db(fext_power[p]):6.1f}   {db(model_power[p]):6.1f} {db(twin_power[p]):6.1f} "
              f"{db(floor[p]):6.1f}    {db(model_excess[p]):6.1f} {db(twin_excess[p]):6.1f} "
              f"{db(bound[p]):6.1f}", file=out)
        if model_excess[p] > bound[p]:
            failures.append(f"pair {p}: model FEXT residual {db(model_excess[p]):.1f} dB over the bound "
                            f"{db(bound[p]):.1f} dB")
        if db(fext_power[p]) - db(truncation[p] + rounding) < min_term_db:
            failures.append(f"pair {p}: the twin's FEXT term is only {db(fext_power[p]):.1f} dB, too close to "
                            f"the quantization for the comparison to say anything")
    if wrapped < min_wrapped:
        failures.append(f"only {wrapped:.1%} of the TRACK decisions see a wrapped aggressor")
    return failures


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("trace")
    args = parser.parse_args(argv)
    try:
        trace = read_trace(args.trace)
    except (OSError, TraceError) as error:
        print(f"ERROR {error}")
        return 2
    build = build_from(trace, argparse.Namespace())
    if not build.thp:
        print("ERROR not a THP build trace")
        return 2
    report = io.StringIO()
    passed, run = check(trace, build, out=report)
    print(report.getvalue(), end="")
    if not passed:
        first = next((line for line in report.getvalue().splitlines() if line.startswith("MISMATCH")), "")
        print(f"FAIL the trace does not match the model: {first}")
        return 1
    engine = next((e for e in reversed(run.engines) if any(s == TRACK for _, s in e.timeline)), None)
    if engine is None:
        print("FAIL the trace never reaches TRACK")
        return 1
    failures = compare(engine)
    for failure in failures:
        print(f"FAIL {failure}")
    if not failures:
        print("PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
