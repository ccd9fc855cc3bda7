"""Float study of the THP build's phase detector far from the optimum.

Usage: python3 -m dv.model.timing_study [scurve|step] [--cable mid] [--rate 400]
       python3 -m dv.model.timing_study trace TRACE --partner PARTNER_FILE
"""

import argparse
import sys

import numpy as np
from scipy.signal import lfilter

from .cable import PHASES, generate
from .mmse import solve
from .params import PAIRS, sec

MODULO = 32.0
FOLD_LIMIT = 2
TOP_LEVEL = 15
THP_TAPS = sec("THP_TAPS")
NOISE = 1.5
SETTLE = 200
LOCK_MSE = 0x4C00 / 65536


class Line:
    """Far-end responses of one cable with its MMSE FFE and feedback set Q, in level units."""

    def __init__(self, cable, rate):
        model = generate(cable, rate)
        solution = solve(model)
        self.il = model.il
        self.ffe = solution.ffe
        self.q = solution.dfe
        self.lag = sec("FFE_PRE") + solution.delay + 2
        self.cache = {}

    def response(self, pair, theta):
        """Taps at a phase theta codes late, with two spare taps ahead of the phase-0 grid."""
        key = (pair, theta)
        if key not in self.cache:
            whole, code = divmod(theta, PHASES)
            row = self.il[pair, code]
            taps = np.zeros(row.size + 4)
            start = 2 - whole
            first = max(0, start)
            taps[first:start + row.size] = row[first - start:]
            self.cache[key] = taps
        return self.cache[key]


def precode(levels, q):
    """Partner's v and our unfolded u = a + 32 k, in float."""
    v = np.zeros(levels.size)
    for m in range(levels.size):
        span = min(m, q.size)
        t = levels[m] - (np.dot(q[:span], v[m - 1::-1][:span]) if span else 0.0)
        v[m] = t - MODULO * np.floor((t + MODULO / 2) / MODULO)
    return v, np.round(v + lfilter(np.concatenate(([0.0], q)), [1.0], v))


def fold(y):
    """Folded level and unfolded decision u of the modulo slicer, and d = y - u."""
    k = np.clip(np.floor((y + MODULO / 2) / MODULO), -FOLD_LIMIT, FOLD_LIMIT)
    level = np.clip(2 * np.floor((y - MODULO * k) / 2) + 1, -TOP_LEVEL, TOP_LEVEL)
    unfolded = level + MODULO * k
    return unfolded, y - unfolded


def dfe_slice(y, q, top=TOP_LEVEL):
    """The DFE build on the same cable: feedback on its own decisions, which
    saturate at top (15, or 79 for a slicer as unbounded as the modulo one)."""
    decided = np.zeros(y.size)
    error = np.zeros(y.size)
    for m in range(y.size):
        span = min(m, q.size)
        soft = y[m] - (np.dot(q[:span], decided[m - 1::-1][:span]) if span else 0.0)
        decided[m] = np.clip(2 * np.floor(soft / 2) + 1, -top, top)
        error[m] = soft - decided[m]
    return decided, error


def edge_error(v_soft):
    """How far the linear estimate of the partner's v lies outside its range."""
    return v_soft - np.clip(v_soft, -MODULO / 2, MODULO / 2)


def mueller_muller(d, w):
    return d[1:] * w[:-1] - d[:-1] * w[1:]


def scurve(line, theta, count, seed=1):
    """Mean detector outputs in level squared, summed over the pairs, and the share of wrong levels."""
    rng = np.random.default_rng(seed)
    sums = dict.fromkeys(("u", "precursor", "rebuilt", "edge", "decided_edge", "dfe", "dfe_outer",
                          "dfe_unbounded"), 0.0)
    wrong = 0.0
    for p in range(PAIRS):
        levels = 2.0 * rng.integers(0, 16, count) - TOP_LEVEL
        noise = rng.uniform(-NOISE, NOISE, count)
        v, u = precode(levels, line.q[p])
        x = np.convolve(v, line.response(p, theta))[:count] + noise
        y = np.convolve(x, line.ffe[p])[:count][line.lag:]
        sent = u[:y.size]
        decided, d = fold(y)
        wrong += np.mean((decided[SETTLE:] - sent[SETTLE:]) % MODULO != 0) / PAIRS
        rebuilt = lfilter([1.0], np.concatenate(([1.0], line.q[p])), decided)
        v_soft = lfilter([1.0], np.concatenate(([1.0], line.q[p])), y)
        e = edge_error(v_soft)
        keep = slice(SETTLE, None)
        sums["u"] += np.mean(mueller_muller(d, decided)[keep])
        sums["precursor"] += np.mean(-2 * d[SETTLE:-1] * decided[SETTLE + 1:])
        sums["rebuilt"] += np.mean(mueller_muller(d, rebuilt)[keep])
        sums["edge"] += np.mean(mueller_muller(e, v_soft)[keep])

        # The same edge on y less the feedback of the partner's sequence
        # rebuilt from our decisions, as the FEXT operand is formed
        folded = decided - MODULO * np.floor((decided + MODULO / 2) / MODULO)
        w, _ = precode(folded, line.q[p])
        r = y - lfilter(np.concatenate(([0.0], line.q[p])), [1.0], w)
        sums["decided_edge"] += np.mean(mueller_muller(edge_error(r), r)[keep])

        x = np.convolve(levels, line.response(p, theta))[:count] + noise
        y = np.convolve(x, line.ffe[p])[:count][line.lag:]
        decided, d = dfe_slice(y, line.q[p])
        terms = mueller_muller(d, decided)[keep]
        outer = (np.abs(decided[SETTLE + 1:]) == TOP_LEVEL) | (np.abs(decided[SETTLE:-1]) == TOP_LEVEL)
        sums["dfe"] += np.mean(terms)
        sums["dfe_outer"] += np.sum(np.where(outer, terms, 0.0)) / terms.size
        decided, d = dfe_slice(y, line.q[p], TOP_LEVEL + FOLD_LIMIT * int(MODULO))
        sums["dfe_unbounded"] += np.mean(mueller_muller(d, decided)[keep])
    return sums, wrong


def step_run(line, step, beats, edge_shift=None, gated=False, ffe_shift=None, seed=3, kp_shift=8, ki_shift=16,
             latency=20):
    """Closed loop with a phase step at beat 2,000. The detector is z on u,
    plus 2^edge_shift times the edge term if given, and with gated only while
    the MSE average of a pair is at LOCK_MSE or above. The FFE is frozen, or
    adapts on the sign of d at ffe_shift with the first precursor held.
    Returns the phase offset and the wrong levels of every beat."""
    rng = np.random.default_rng(seed)
    levels = 2.0 * rng.integers(0, 16, (PAIRS, beats)) - TOP_LEVEL
    v = np.zeros((PAIRS, beats))
    u = np.zeros((PAIRS, beats))
    for p in range(PAIRS):
        v[p], u[p] = precode(levels[p], line.q[p])
    noise = rng.uniform(-NOISE, NOISE, (PAIRS, beats))
    span = line.il.shape[2] + 4
    taps = line.ffe.shape[1]
    x = np.zeros((PAIRS, beats))
    y = np.zeros(PAIRS)
    decided = np.zeros((PAIRS, beats))
    d = np.zeros((PAIRS, beats))
    v_soft = np.zeros((PAIRS, beats))
    offsets = np.zeros(beats, dtype=int)
    wrong = np.zeros(beats, dtype=int)
    phase = integrator = 0.0
    ffe = line.ffe.copy()
    pre = sec("FFE_PRE")
    mse = np.zeros(PAIRS)
    queue = []
    offset = 0
    for n in range(beats):
        if n == 2000:
            offset += step
        # A loop that runs away is lost, and the grid holds three symbols
        theta = min(max(offset + int(np.floor(phase)), -PHASES + 8), PHASES - 8)
        offsets[n] = theta
        for p in range(PAIRS):
            h = line.response(p, theta)[::-1]
            recent = v[p, max(n - span + 1, 0):n + 1]
            x[p, n] = np.dot(h[-recent.size:], recent) + noise[p, n]
            recent = x[p, max(n - taps + 1, 0):n + 1]
            y[p] = np.dot(ffe[p, ::-1][-recent.size:], recent)
        m = n - line.lag
        if m < 1:
            continue
        decided[:, m], d[:, m] = fold(y)
        wrong[m] = np.sum((decided[:, m] - u[:, m]) % MODULO != 0)
        mse += (d[:, m] ** 2 - mse) / 1024
        if ffe_shift is not None and n >= taps:
            window = x[:, n - taps + 1:n + 1][:, ::-1] * 2.0 ** -ffe_shift
            window[:, pre - 1] = 0.0
            ffe -= np.sign(d[:, m])[:, None] * window
        for p in range(PAIRS):
            history = v_soft[p, max(m - THP_TAPS, 0):m]
            v_soft[p, m] = y[p] - np.dot(line.q[p, ::-1][-history.size:], history)
        z = np.sum(d[:, m] * decided[:, m - 1] - d[:, m - 1] * decided[:, m])
        if edge_shift is not None and (not gated or np.any(mse >= LOCK_MSE)):
            e = edge_error(v_soft[:, m - 1:m + 1])
            z += 2.0 ** edge_shift * np.sum(e[:, 1] * v_soft[:, m - 1] - e[:, 0] * v_soft[:, m])
        queue.append(z)
        if len(queue) > latency:
            z = queue.pop(0)
            phase += z * 2.0 ** -kp_shift + integrator * 2.0 ** -ki_shift
            integrator += z
    return offsets, wrong


def read_partner(path):
    """Partner precoder taps (tap, pair) in real units from a partner_thp file."""
    taps = np.zeros((THP_TAPS, PAIRS))
    with open(path) as lines:
        for text in lines:
            if text.strip() and not text.startswith("#"):
                pair, tap, code = (int(word) for word in text.split())
                taps[tap - 1, pair] = code / (1 << sec("FB_COEF_FRAC"))
    return taps


def trace_windows(path, partner, window=1024):
    """z on u and the edge term of a THP run's TRACK decisions, as the model
    replays its trace, in windows of decisions with phase_code and MSE."""
    import bisect
    import io

    from .check import build_from, check, read_trace
    from .sequencer import TRACK

    trace = read_trace(path)
    build = build_from(trace, argparse.Namespace())
    passed, run = check(trace, build, out=io.StringIO())
    if not passed:
        print("the trace does not match the model")
        return 1
    engine = next(e for e in reversed(run.engines) if any(s == TRACK for _, s in e.timeline))
    count = engine.decisions
    rows = slice(engine.pad, engine.pad + count)
    decided = engine.hat[rows].astype(float)
    y = engine.z[:count] / (1 << sec("SLICE_FRAC"))
    d = y - decided
    v_soft = np.column_stack([lfilter([1.0], np.concatenate(([1.0], partner[:, p])), y[:, p])
                              for p in range(PAIRS)])
    e = edge_error(v_soft)
    on_u = np.concatenate(([0.0], (d[1:] * decided[:-1] - d[:-1] * decided[1:]).sum(axis=1)))
    edge = np.concatenate(([0.0], (e[1:] * v_soft[:-1] - e[:-1] * v_soft[1:]).sum(axis=1)))
    cycles = np.array(engine.t0[build.ffe_pre:build.ffe_pre + count]) + 10
    starts = [cycle for cycle, _ in engine.phases]
    first = int(np.argmax(engine.track[rows])) + 4 * window
    print("decisions  phase_code  MSE     z on u   edge")
    for low in range(first, count - window + 1, window):
        codes = [engine.phases[bisect.bisect_right(starts, c) - 1][1] for c in cycles[low:low + window:window // 4]]
        codes = " ".join(f"{c - 128 if c >= 64 else c:+d}" for c in codes)
        span = slice(low, low + window)
        print(f"{low:6d}   {codes:>14}  {np.mean(d[span] ** 2):.3f}  {on_u[span].mean():+7.2f}  "
              f"{edge[span].mean():+7.3f}")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="S-curves and phase steps of the THP detector in float.")
    parser.add_argument("what", choices=("scurve", "step", "trace"))
    parser.add_argument("trace", nargs="?")
    parser.add_argument("--partner")
    parser.add_argument("--cable", default="mid")
    parser.add_argument("--rate", type=int, default=400)
    parser.add_argument("--count", type=int, default=40000)
    parser.add_argument("--steps", default="20,-20")
    parser.add_argument("--edge-shifts", default="3")
    parser.add_argument("--gated", action="store_true")
    parser.add_argument("--ffe-shift", type=int)
    args = parser.parse_args(argv)
    if args.what == "trace":
        if not args.trace or not args.partner:
            parser.error("trace needs TRACE and --partner")
        return trace_windows(args.trace, read_partner(args.partner))
    line = Line(args.cable, args.rate)

    if args.what == "scurve":
        print(f"{args.cable} {args.rate} MBd, mean z in level squared over the pairs, frozen equalizers")
        print("code  wrong  " + "  ".join(f"{k:>7.7}" for k in ("u", "precursor", "rebuilt", "edge", "decided_edge",
                                                                 "dfe", "dfe_outer", "dfe_unbounded")))
        for theta in (-40, -32, -24, -20, -16, -12, -8, -4, 0, 4, 8, 12, 14, 16, 18, 20, 24, 32, 40):
            sums, wrong = scurve(line, theta, args.count)
            print(f"{theta:+4d}  {wrong:5.3f}  " + "  ".join(f"{sums[k]:+7.2f}" for k in sums))
        return 0

    for step in (int(s) for s in args.steps.split(",")):
        for shift in [None] + [int(s) for s in args.edge_shifts.split(",")]:
            offsets, wrong = step_run(line, step, 12000, shift, args.gated, args.ffe_shift)
            name = "z on u" if shift is None else f"z on u + 2^{shift} edge"
            marks = range(2500, 12001, 1000)
            print(f"step {step:+d}, {name}: phase " + " ".join(f"{offsets[b - 1]:+d}" for b in marks)
                  + "; wrong levels per 1,000 beats: " + " ".join(str(int(wrong[b - 1000:b].sum())) for b in marks))
    return 0


if __name__ == "__main__":
    sys.exit(main())
