"""Self-tests of the reference model: python3 -m dv.model.selftest NAME [--out DIR]."""

import argparse
import io
import re
import sys
from functools import partial
from pathlib import Path

import numpy as np

from .cable import CABLES, RATES, generate, read_cable, simulate
from .check import check
from .coef import FILTER_BY_NAME, CoefficientSet, RECEIVE, window_words
from .fixed import pack
from .float_model import FloatDatapath, FloatSet, snr_db
from .mmse import coefficient_codes, read_coefficients, solve
from .params import AGGRESSORS, PAIRS, ROOT, Build, sec
from .regs import FFE_INIT_RESET, OKAY, SLVERR, RegisterFile
from .sec_model import Datapath, Segment, random_coefficients, level
from .trace import Trace, TraceError, format_trace, parse
from . import selftest_adapt, selftest_startup, selftest_steprule

CASES = ROOT / "dv" / "tests" / "cases"


class Failure(Exception):
    pass


def expect(condition, message):
    if not condition:
        raise Failure(message)


# Scalar reference, one decision at a time with Python integers

def _round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def _sat(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return min(max(value, low), high)


def scalar_reference(build, x, txsym, sets, offset, gain, bulk, align, forced=None, quiet=None):
    """Decision indices and soft values straight from the equations.

    sets is one coefficient set, or a list of (first index, set) in order.
    """
    if not isinstance(sets, list):
        sets = [(0, sets)]

    def coefs_at(index):
        return [c for first, c in sets if first <= index][-1]

    count = len(x)
    a = [[0 if quiet and quiet[m] else 2 * txsym[m][q] - 15 for q in range(PAIRS)] for m in range(count)]
    trimmed = [[_sat(_round_shift((x[i][p] - offset[p]) * gain[p], 8), 14) for p in range(PAIRS)]
               for i in range(count)]
    low = min(bulk)
    r = [[0] * PAIRS for _ in range(count)]
    for j in range(count):
        coefs = coefs_at(j)
        for p in range(PAIRS):
            source = j - (bulk[p] - low)
            t = trimmed[source][p] if source >= 0 else 0
            d = j - 8 - align[p]
            total = 0
            for k in range(build.echo_taps):
                if d - k >= 0:
                    total += int(coefs.echo[p][k]) * a[d - k][p]
            for s, q in enumerate(AGGRESSORS[p]):
                for k in range(build.next_taps):
                    if d - k >= 0:
                        total += int(coefs.next[3 * p + s][k]) * a[d - k][q]
            r[j][p] = _sat(_round_shift(t * 512 - total, 8), 16)
    decisions = count - build.ffe_pre
    history = [[0] * PAIRS for _ in range(decisions)]
    out = []
    for n in range(decisions):
        row = []
        coefs = coefs_at(n)
        for p in range(PAIRS):
            acc = 0
            for k in range(build.ffe_taps):
                m = n + build.ffe_pre - k
                if m >= 0:
                    acc += int(coefs.ffe[p][k]) * r[m][p]
            y = _sat(_round_shift(acc, 4), 24)
            z = y
            for k in range(1, build.dfe_taps + 1):
                if n - k >= 0:
                    z -= int(coefs.dfe[p][k - 1]) * history[n - k][p]
            for s, q in enumerate(AGGRESSORS[p]):
                for lag in range(2, build.fext_taps + 2):
                    if n - lag >= 0:
                        z -= int(coefs.fext[3 * p + s][lag - 2]) * history[n - lag][q]
            index = min(max((z >> 15) + 8, 0), 15)
            soft = _sat(_round_shift(z, 6), 16)
            row.append((index, soft))
        for p in range(PAIRS):
            history[n][p] = forced[n][p] if forced is not None and forced[n] is not None else 2 * row[p][0] - 15
        out.append(row)
    return out


# Tests

def test_units(out):
    """Vectorized model against the scalar reference on random runs with saturation."""
    rng = np.random.default_rng(7)
    build = Build(echo_taps=12, next_taps=6, fext_taps=4, ffe_taps=6, ffe_pre=2, dfe_taps=5)
    for run in range(3):
        count = 300
        coefs = random_coefficients(build, rng, scale=(0.02, 0.2, 0.9)[run])
        x = rng.integers(-512, 512, (count, PAIRS))
        txsym = rng.integers(0, 16, (count, PAIRS))
        offset = rng.integers(-512, 512, PAIRS) if run else np.zeros(PAIRS, dtype=int)
        gain = rng.integers(0, 4096, PAIRS) if run else np.full(PAIRS, 1024)
        bulk = rng.integers(0, 32, PAIRS)
        align = rng.integers(0, 64, PAIRS)
        segment = Segment.plain(x, txsym, coefs,
                                offset=np.tile(offset, (count, 1)), gain=np.tile(gain, (count, 1)),
                                bulk=np.tile(bulk, (count, 1)), align=np.tile(align, (count, 1)))
        result = Datapath(build).run(segment)
        reference = scalar_reference(build, x.tolist(), txsym.tolist(), coefs, offset.tolist(),
                                     gain.tolist(), bulk.tolist(), align.tolist())
        for n, row in enumerate(reference):
            for p in range(PAIRS):
                seen = (int(result.index[n, p]), int(result.soft[n, p]))
                expect(seen == row[p], f"run {run} decision {n} pair {p}: model {seen}, reference {row[p]}")
        flags = {k: int(np.sum(v)) for k, v in result.overflow.items()}
        print(f"run {run}: {len(reference)} decisions match, saturations {flags}", file=out)
        if run == 2:
            expect(all(flags.values()), "the large run must saturate every stage")
    test_precoder(out)
    test_dither(out)
    test_slice_flags(out)


def test_slice_flags(out):
    """Overflow flags of the slicer on plain ints against the vectorized slicers, edges included."""
    from .sec_model import slice_modulo, slice_modulo_saturates, slice_saturates, slice_value

    rng = np.random.default_rng(11)
    edges = np.concatenate([np.arange(-(1 << 23), (1 << 23), 97), rng.integers(-(1 << 40), 1 << 40, 20000)])
    for pam2 in (False, True):
        for name, vectorized, scalar in (("slice_value", slice_value, slice_saturates),
                                         ("slice_modulo", slice_modulo, slice_modulo_saturates)):
            want = vectorized(edges, pam2)[-1]
            seen = np.array([scalar(z, pam2) for z in edges.tolist()])
            wrong = np.nonzero(want != seen)[0]
            expect(not len(wrong), f"{name} with PAM2 {pam2}: flag of z {edges[wrong[:1]].tolist()} differs")
            expect(want.any() and not want.all(), f"{name} with PAM2 {pam2}: the sweep must set and clear the flag")
    print(f"slicer overflow flags: {len(edges)} values agree on both slicers and both alphabets", file=out)


def test_dither(out):
    """The dither register has the full period of x^20 + x^17 + 1, and the dithered step is
    unbiased for every P, at every shift past P, down to the smallest regressor."""
    from . import dither

    word, period = 1, 0
    while True:
        word = dither.lfsr_step(word)
        period += 1
        if word == 1 or period > 1 << 20:
            break
    expect(period == (1 << 20) - 1, f"the dither register repeats after {period} steps")

    uses = 200_000
    words = np.empty(uses, dtype=np.int64)
    word = dither.seeds()[:1]
    for n in range(uses):
        words[n] = word[0]
        word = dither.advance(word)
    worst = 0.0
    for p_bits in (12, 17, 18, 20):
        for shift in range(p_bits + 1, 31):
            for x in (1, -1, 3, -7, 2):
                exact = x * 2.0 ** (p_bits - shift)
                steps = dither.step(np.full(uses, x), shift, p_bits, words)
                spread = np.sqrt(abs(exact) * (1 + abs(exact)) / uses)
                off = abs(steps.mean() - exact) / spread
                worst = max(worst, off)
                expect(off < 5, f"P {p_bits}, shift {shift}, regressor {x}: mean step {steps.mean():.3g}, "
                                f"exact {exact:.3g}")
                expect(np.all(np.abs(steps - exact) < 1), f"P {p_bits}, shift {shift}: a step is 1 LSB off or more")
    print(f"dither: period {period}, dithered steps within {worst:.1f} standard errors of exact", file=out)


def scalar_precoder(levels, taps, quiet):
    """v(m) = mod32(a(m) - sum P[k-1] v(m-k)) in Q5.19, truncated to Q5.5, with quiet forcing 0."""
    history = []
    out = []
    for m, row in enumerate(levels):
        values = []
        for p in range(PAIRS):
            if quiet[m]:
                values.append(0)
                continue
            acc = row[p] << 19
            for k in range(1, len(taps[p]) + 1):
                if m - k >= 0:
                    acc -= int(taps[p][k - 1]) * history[m - k][p]
            v = acc >> 14
            values.append(((v + 512) & 1023) - 512)
        history.append(values)
        out.append(values)
    return out


def test_precoder(out):
    """THP precoder of the model against a scalar reference, wraps and quiet included."""
    rng = np.random.default_rng(5)
    count = 400
    txsym = rng.integers(0, 16, (count, PAIRS))
    quiet = np.zeros(count, dtype=bool)
    quiet[150:170] = True
    taps = rng.integers(-(1 << 17), 1 << 17, (PAIRS, sec("THP_TAPS"))) // 8
    levels = np.where(quiet[:, None], 0, level(txsym))
    from .sec_model import TransmitHistory

    values, known = TransmitHistory.precode(levels, quiet, [(0, taps)])
    reference = scalar_precoder(levels.tolist(), taps.tolist(), quiet.tolist())
    expect(known.all(), "precoder output unknown with known taps")
    expect(values.tolist() == reference, "precoder differs from the scalar reference")
    wraps = int(np.sum(np.abs(values) > 400))
    print(f"{count} precoded beats match, {wraps} near the modulo edge", file=out)
    expect(wraps > 0, "the run never came near the modulo edge")


def test_float(out):
    """Bit-accurate model against its float twin on the mid cable, within rounding bounds."""
    model = generate("mid", 400)
    solution = solve(model)
    codes = coefficient_codes(solution)
    rng = np.random.default_rng(3)
    count = 4000
    far = rng.integers(0, 16, (count, PAIRS))
    txsym = rng.integers(0, 16, (count, PAIRS))
    x = simulate(model, level(far), level(txsym))
    fixed = Datapath().run(Segment.plain(x, txsym, CoefficientSet(codes)))
    twin = FloatDatapath().run(x, txsym, FloatSet.from_codes(codes), forced=level(fixed.index))
    # trim, residual, FFE and soft rounding, each at most half an LSB
    ffe = np.abs(codes["ffe"]).sum(axis=1) / (1 << sec("FFE_COEF_FRAC"))
    bound = ffe * (2.0 ** -3 + 2.0 ** -4) + 2.0 ** -15 + 2.0 ** -9
    start = Build().flush
    difference = np.abs(fixed.soft[start:] / 256.0 - twin.z[start:])
    worst = difference.max(axis=0)
    print(f"largest soft difference per pair {np.round(worst, 5)}, bounds {np.round(bound, 5)}", file=out)
    expect(np.all(worst <= bound), "soft values differ from the float twin by more than rounding")
    expect(np.all(worst > 0), "no rounding seen at all, the comparison is not exercising anything")
    own = FloatDatapath().run(x, txsym, FloatSet.from_codes(codes))
    agree = np.mean(own.index[start:] == fixed.index[start:])
    print(f"decisions agreeing with the free-running twin: {agree:.5f}", file=out)
    expect(agree > 0.999, "free-running float twin decides differently")


def tiny_trace(build, seed=1, quiet_at=None):
    """A small run built by hand: two sets loaded and swapped in, the second in
    mid-traffic, with the expected outputs from the scalar reference rather than
    from the model under test."""
    rng = np.random.default_rng(seed)
    sets = []
    for _ in range(2):
        coefs = random_coefficients(build, rng, scale=0.05)
        coefs.values["ffe"][:, build.ffe_pre] = 1 << (sec("FFE_COEF_FRAC") - 3)
        sets.append(coefs)
    trace = Trace(params={"THP": 0, "ECHO_TAPS": build.echo_taps, "NEXT_TAPS": build.next_taps,
                          "FEXT_TAPS": build.fext_taps, "FFE_TAPS": build.ffe_taps,
                          "FFE_PRE": build.ffe_pre, "DFE_TAPS": build.dfe_taps})
    trace.resets = [0, 1, 2]
    command = 1 << sec("CMD_SWAP") | sec("SWAP_RX") << sec("CMD_CLASS_LSB")
    span = sec("SWAP_DRAIN") + build.echo_taps + sec("SWAP_LEAD")

    def load(coefs, cycle):
        for offset, value in window_words(build, coefs.values):
            trace.writes.append((cycle, sec("SHADOW_BASE") + offset, value & 0x3FFFF, 0x7))
            cycle += 1
        return cycle

    # the automatic start is halted at once, and SWAP_DONE is the only enabled interrupt
    trace.writes.append((3, sec("REG_CMD"), 1 << sec("CMD_HALT"), 0x1))
    trace.writes.append((4, sec("REG_IRQ_ENABLE"), 1 << sec("IRQ_SWAP_DONE"), 0xF))

    # first set before traffic, so i0 is beat 0
    cycle = load(sets[0], 5)
    trace.writes.append((cycle, sec("REG_CMD"), command, 0x1))
    first = cycle + 2
    switch = [span]
    end_first = first + span + build.ffe_pre + sec("LAT_CYCLES")

    # clear SWAP_DONE, then load the second set, which switches in after the
    # post-reset hold, so that both sets see their DFE and FEXT terms
    trace.writes.append((end_first + 1, sec("REG_IRQ_STATUS"), 1 << sec("IRQ_SWAP_DONE"), 0x1))
    cycle = load(sets[1], max(end_first + 2, first + build.held))
    swap_cycle = cycle + 1
    trace.writes.append((swap_cycle, sec("REG_CMD"), command, 0x1))
    switch.append(swap_cycle + 2 - first + span)
    count = switch[1] + 40
    x = rng.integers(-200, 200, (count, PAIRS))
    txsym = rng.integers(0, 16, (count, PAIRS))

    # optional quiet stretch: CTRL.QUIET set in cycle w, reaching the beats from quiet_at[1] on
    quiet = [False] * count
    if quiet_at is not None:
        write_cycle, quiet_from = quiet_at
        trace.writes.append((first + write_cycle, sec("REG_CTRL"), sec("CTRL_RESET") | 1 << sec("CTRL_QUIET"), 0x1))
        trace.writes.sort(key=lambda w: w[0])
        for i in range(count):
            quiet[i] = first + i >= first + write_cycle + quiet_from
    for i in range(count):
        trace.inputs.append((first + i, 1, pack(x[i], 10), 1, pack(txsym[i], 4)))
    trace.end = first + count + 30

    # decisions before the first set and its FFE span see the initialized set, not compared here
    known_from = switch[0] + build.ffe_taps - build.ffe_pre - 1
    trace.params["FLUSH_FROM"] = known_from
    garbage = [[int(v) for v in rng.integers(0, 16, PAIRS)] for _ in range(count)]
    forced = [[0] * PAIRS if n < build.held else [2 * g - 15 for g in garbage[n]] if n < known_from else None
              for n in range(count)]
    reference = scalar_reference(build, x.tolist(), txsym.tolist(), [(0, sets[0]), (switch[1], sets[1])],
                                 [0] * 4, [1024] * 4, [0] * 4, [0] * 4, forced, quiet)
    for n, row in enumerate(reference):
        cycle = first + n + build.ffe_pre + sec("LAT_CYCLES")
        if n < known_from:
            row = [(garbage[n][p], 0) for p in range(PAIRS)]
        word = 0
        for p, (index, soft) in enumerate(row):
            word |= ((index << 16) | (soft & 0xFFFF)) << (20 * p)
        trace.decisions[cycle] = word
    for i in range(build.ffe_pre):
        trace.decisions[first + i + sec("LAT_CYCLES")] = int(rng.integers(0, 1 << 40))
    for i in range(count):
        word = 0 if quiet[i] else pack((2 * txsym[i] - 15) * 32, 10)
        trace.txdac[first + i + sec("TXDAC_LAT")] = word

    # irq follows SWAP_DONE one cycle after it reads high, and the clear two cycles after the write
    end_second = first + switch[1] + build.ffe_pre + sec("LAT_CYCLES")
    trace.irq = [(0, 0), (end_first + 1, 1), (end_first + 3, 0), (end_second + 1, 1)]
    trace.sets = sets
    trace.last_beat = first + count - 1
    return trace, known_from


def init_set(build):
    """The live set INIT leaves: cancellers, FEXT and DFE cleared, FFE_INIT at the main tap."""
    values = {}
    for name in RECEIVE:
        filt = FILTER_BY_NAME[name]
        values[name] = np.zeros((filt.rows, filt.taps(build)), dtype=np.int64)
    values["ffe"][:, build.ffe_pre] = FFE_INIT_RESET
    return CoefficientSet(values)


def tiny_reset_trace(build, seed=1):
    """The hand-built run, cut by a reset while decisions are in flight and
    followed by a second stretch of traffic. The automatic start after reset
    initializes the live bank, so the second stretch runs on the INIT set."""
    trace, known_from = tiny_trace(build, seed)
    rng = np.random.default_rng(seed + 100)
    cut = trace.last_beat + 4
    # outputs are registered, so the first reset cycle still shows its beats
    trace.decisions = {c: w for c, w in trace.decisions.items() if c <= cut}
    trace.txdac = {c: w for c, w in trace.txdac.items() if c <= cut}
    trace.irq = [(c, v) for c, v in trace.irq if c <= cut] + [(cut + 1, 0)]
    trace.resets += list(range(cut, cut + 3))
    first = cut + 6
    count = 60
    x = rng.integers(-200, 200, (count, PAIRS))
    txsym = rng.integers(0, 16, (count, PAIRS))
    for i in range(count):
        trace.inputs.append((first + i, 1, pack(x[i], 10), 1, pack(txsym[i], 4)))
        trace.txdac[first + i + sec("TXDAC_LAT")] = pack((2 * txsym[i] - 15) * 32, 10)
    reference = scalar_reference(build, x.tolist(), txsym.tolist(), init_set(build), [0] * 4, [1024] * 4,
                                 [0] * 4, [0] * 4)
    for n, row in enumerate(reference):
        word = 0
        for p, (index, soft) in enumerate(row):
            word |= ((index << 16) | (soft & 0xFFFF)) << (20 * p)
        trace.decisions[first + n + build.ffe_pre + sec("LAT_CYCLES")] = word
    for i in range(build.ffe_pre):
        trace.decisions[first + i + sec("LAT_CYCLES")] = 0
    trace.end = first + count + 30
    return trace, len(reference)


def run_check(text, build):
    report = io.StringIO()
    try:
        passed, run = check(parse(text.splitlines()), build, out=report)
    except TraceError as error:
        return False, str(error), None
    return passed, report.getvalue(), run


def test_held_writes(out):
    """Write beats wait for the reads taken before them."""
    from dv.model.trace import Trace, held_writes
    trace = Trace()
    trace.resets = [0, 1]
    trace.reads = [(10, 0x1000, 4)]
    trace.read_beats = [15, 16, 17, 18]
    trace.writes = [(9, 4, 1, 15), (11, 4, 2, 15), (12, 4, 3, 15), (30, 4, 4, 15)]
    cycles = [w[0] for w in held_writes(trace)]
    expect(cycles == [9, 16, 17, 30], f"held write cycles {cycles}, expected [9, 16, 17, 30]")
    print(f"held writes act as if taken in {cycles}", file=out)


def with_responses(trace, refused_cycle):
    """Single-beat write commands answered three cycles later, plus one write of the
    live window answered SLAVEERROR."""
    trace.params["WRITE_RESPONSES"] = 1
    trace.writes.append((refused_cycle, sec("LIVE_BASE"), 1, 0xF))
    trace.writes.sort(key=lambda w: w[0])
    trace.write_commands = [(c, 1) for c, *_ in trace.writes]
    trace.write_answers = [(c + 3, SLVERR if c == refused_cycle else OKAY) for c, *_ in trace.writes]
    return trace


def test_write_responses(build, out):
    """Write responses against the model's judgement of each beat."""
    trace, _ = tiny_trace(build)
    refused = next(c for c, address, data, _ in trace.writes
                   if address == sec("REG_CMD") and data >> sec("CMD_SWAP") & 1) + 1
    text = format_trace(with_responses(trace, refused))
    passed, report, _ = run_check(text, build)
    print("good trace with responses: " + report.strip().splitlines()[-1], file=out)
    expect(passed, "the hand-built trace with responses must pass:\n" + report)
    expect("1 write responses" not in report and " 0 compared" not in report, "no write response compared")
    flip = lambda t, i: t.write_answers.__setitem__(i, (t.write_answers[i][0], OKAY + SLVERR - t.write_answers[i][1]))
    mutants = {
        "refused write answered OKAY": lambda t: flip(t, [c for c, _ in t.write_commands].index(refused)),
        "accepted write answered SLAVEERROR": lambda t: flip(t, 5),
        "write response lost": lambda t: t.write_answers.pop(3),
        "write response added": lambda t: t.write_answers.append((t.write_answers[-1][0] + 1, OKAY)),
    }
    for name, mutate in mutants.items():
        mutant = parse(text.splitlines())
        mutate(mutant)
        passed, report, _ = run_check(format_trace(mutant), build)
        lines = [line for line in report.splitlines() if "write" in line]
        print(f"mutant '{name}': {'passed' if passed else 'failed'} ({lines[0] if lines else ''})", file=out)
        expect(not passed, f"mutant '{name}' was not caught")


def test_checker(out):
    """The trace checker on a hand-built trace and on mutants of it."""
    test_held_writes(out)
    build = Build(echo_taps=2, next_taps=1, fext_taps=1, ffe_taps=2, ffe_pre=1, dfe_taps=1)
    trace, known_from = tiny_trace(build)
    text = format_trace(trace)
    passed, report, run = run_check(text, build)
    print("good trace: " + report.strip(), file=out)
    expect(passed, "the hand-built trace must pass:\n" + report)
    expected_checked = len(trace.decisions) - build.ffe_pre - known_from
    expect(run.summary["checked"] == expected_checked,
           f"checked {run.summary['checked']} decisions, expected {expected_checked}")

    decision_cycles = sorted(trace.decisions)
    late = decision_cycles[known_from + 5]
    mutants = {
        "soft value bit": lambda t: t.decisions.__setitem__(late, t.decisions[late] ^ 0x1),
        "decision index": lambda t: t.decisions.__setitem__(late, t.decisions[late] ^ (1 << 36)),
        "missing decision": lambda t: t.decisions.pop(late),
        "decision a cycle late": lambda t: t.decisions.__setitem__(
            decision_cycles[-1] + 1, t.decisions.pop(decision_cycles[-1])),
        "extra decision": lambda t: t.decisions.__setitem__(decision_cycles[0] - 1, 0),
        "txdac word": lambda t: t.txdac.__setitem__(min(t.txdac), t.txdac[min(t.txdac)] ^ 0x20),
        "missing txdac": lambda t: t.txdac.pop(max(t.txdac)),
        "second swap one cycle later": lambda t: t.writes.__setitem__(
            -1, (t.writes[-1][0] + 1,) + tuple(t.writes[-1][1:])),
        "second swap one cycle earlier": lambda t: t.writes.__setitem__(
            -1, (t.writes[-1][0] - 1,) + tuple(t.writes[-1][1:])),
        "coefficient write lost": lambda t: t.writes.pop(len(t.writes) - 3),
        "DFE write of the second set lost": lambda t: t.writes.pop(len(t.writes) - 2),
        "reset_req high over the second load": lambda t: t.reset_req.extend(
            [(t.writes[-3][0], 1), (t.writes[-2][0] + 1, 0)]),
        "irq a cycle late": lambda t: t.irq.__setitem__(1, (t.irq[1][0] + 1, 1)),
        "irq never cleared": lambda t: t.irq.pop(2),
        "irq never raised": lambda t: t.irq.clear(),
        "irq clear lost": lambda t: [t.writes.pop(i) for i, w in enumerate(t.writes)
                                     if w[1] == sec("REG_IRQ_STATUS")],
    }
    for name, mutate in mutants.items():
        mutant = parse(text.splitlines())
        mutate(mutant)
        passed, report, _ = run_check(format_trace(mutant), build)
        first = report.strip().splitlines()[0] if report.strip() else ""
        print(f"mutant '{name}': {'passed' if passed else 'failed'} ({first})", file=out)
        expect(not passed, f"mutant '{name}' was not caught")

    test_write_responses(build, out)

    # quiet may reach the beats of w - 1 to w + 4, and must reach every later one
    for lag, should_pass in ((-2, False), (-1, True), (3, True), (5, True), (6, False)):
        trace, _ = tiny_trace(build, quiet_at=(40, lag))
        passed, report, _ = run_check(format_trace(trace), build)
        first = report.strip().splitlines()[0]
        print(f"quiet from w{lag:+d}: {'passed' if passed else 'failed'} ({first})", file=out)
        expect(passed == should_pass, f"quiet reaching beats from w{lag:+d} was {'rejected' if should_pass else 'accepted'}")

    # a reset in mid-traffic drops the beats in flight, and INIT rewrites the live set
    trace, second = tiny_reset_trace(build)
    text = format_trace(trace)
    passed, report, run = run_check(text, build)
    print("reset trace: " + report.strip(), file=out)
    expect(passed, "the trace with a reset must pass:\n" + report)
    expect(len(run.schedule.segments) == 2, "the reset must split the run in two")
    after = sorted(c for c in trace.decisions if c > trace.resets[-1])
    for name, mutate in {
        "beat in flight kept": lambda t: t.decisions.__setitem__(t.resets[-3] + 1, 0),
        "beat of the first reset cycle dropped": lambda t: t.decisions.pop(t.resets[-3]),
        "second stretch decision": lambda t: t.decisions.__setitem__(after[30], t.decisions[after[30]] ^ 0x100),
        "irq still high in reset": lambda t: t.irq.pop(),
    }.items():
        mutant = parse(text.splitlines())
        mutate(mutant)
        passed, report, _ = run_check(format_trace(mutant), build)
        first = report.strip().splitlines()[0] if report.strip() else ""
        print(f"mutant '{name}': {'passed' if passed else 'failed'} ({first})", file=out)
        expect(not passed, f"mutant '{name}' was not caught")

    for name, text_bad in (("empty", ""), ("unparsed line", text.replace("\nI ", "\nK 5 1\nI ", 1)),
                           ("no end", "\n".join(text.splitlines()[:-1]))):
        passed, report, _ = run_check(text_bad, build)
        print(f"bad trace '{name}': {report.strip()}", file=out)
        expect(not passed, f"bad trace '{name}' was accepted")


def spec_register_table():
    """(address, field, msb, lsb, access, reset) rows from the register table of the specification."""
    text = (ROOT / "doc" / "interface.rst").read_text()
    section = text[text.index("\nRegisters\n"):]
    section = section[:section.index("\nInterrupt\n")]
    rows = re.split(r"\n   \* -", section)[2:]
    result = []
    address = None
    for row in rows:
        cells = [" ".join(c.split()) for c in re.split(r"\n     -", row)]
        if len(cells) < 7:
            continue
        if cells[0]:
            address = cells[0]
            name = cells[1]
        result.append((address, name, cells[2], cells[3], cells[4], cells[5]))
    return result


def test_regs(out):
    """Register model reset values and access types against the specification's table."""
    regs = RegisterFile()
    fields = {}
    for item in regs.fields:
        fields.setdefault(item.address, []).append(item)
    thp_fields = {}
    for item in RegisterFile(Build(thp=1)).fields:
        thp_fields.setdefault(item.address, []).append(item)
    rows = spec_register_table()
    expect(len(rows) > 60, f"only {len(rows)} register rows found in the specification")
    compared = 0
    for address_text, name, bits, field_name, access, reset in rows:
        match = re.fullmatch(r"0x([0-9A-Fa-f]+)(?: \+ (2\(3c \+ h\)|p))?", address_text)
        expect(match, f"address '{address_text}' not understood")
        base = int(match.group(1), 16)
        addresses = [base] if not match.group(2) else (
            [base + p for p in range(PAIRS)] if match.group(2) == "p" else [base + 2 * i for i in range(15)])
        bit_groups = [b.strip() for b in bits.split(",")]
        first_gear = 4 * (base & 1)
        names = [field_name] if len(bit_groups) == 1 else [f"GEAR{first_gear + i}" for i in range(len(bit_groups))]
        for address in addresses:
            for bit_text, each in zip(bit_groups, names):
                msb, _, lsb = bit_text.partition(":")
                msb, lsb = int(msb), int(lsb or msb)
                candidates = [f for f in fields.get(address, []) if f.lsb == lsb and f.msb == msb]
                expect(candidates, f"{name} {each} [{msb}:{lsb}] at {address:#x} missing from the model")
                item = candidates[0]
                expect(item.access == access, f"{name}.{each}: model access {item.access}, spec {access}")
                # "a / b" resets the DFE build to a and the THP build to b
                if " / " in reset:
                    thp_item = [f for f in thp_fields[address] if f.lsb == lsb and f.msb == msb][0]
                    dfe_reset, thp_reset = (int(value, 16) for value in reset.split(" / "))
                    expect((item.reset, thp_item.reset) == (dfe_reset, thp_reset),
                           f"{name}.{each}: model resets {item.reset:x} / {thp_item.reset:x}, spec {reset}")
                elif reset != "build" and "see" not in reset:
                    expect(item.reset == int(reset, 16),
                           f"{name}.{each}: model reset {item.reset:x}, spec {reset}")
                compared += 1
    print(f"{compared} fields agree with the specification's register table", file=out)

    # step table after reset, against the table in the Steps section
    text = (ROOT / "doc" / "interface.rst").read_text()
    table = text[text.index(".. list-table:: Step table after"):]
    table = table[:table.index("\nWhich classes run")]
    steps = 0
    for row in re.split(r"\n   \* - ", table)[2:]:
        cells = [" ".join(c.split()) for c in re.split(r"\n     - ", row)]
        name = cells[0].split()[0].upper()
        for h, phase in enumerate(("CANCEL", "EQUALIZE", "TRACK")):
            for gear, value in enumerate(int(v) for v in cells[1 + h].split(",")):
                expect(regs.get(f"STEP_{name}_{phase}", f"GEAR{gear}") == value,
                       f"STEP_{name}_{phase}.GEAR{gear} resets to {regs.get(f'STEP_{name}_{phase}', f'GEAR{gear}')}, "
                       f"the step table says {value}")
                steps += 1
    expect(steps == 120, f"only {steps} step table entries found")
    print(f"{steps} step table reset values agree with the specification", file=out)

    # read-back of reset values and behaviours
    expect(regs.read(sec("REG_ID")) == (sec("ID_VALUE"), OKAY), "ID")
    expect(regs.read(sec("REG_CTRL"))[0] == sec("CTRL_RESET"), "CTRL reset")
    expect(regs.write(sec("REG_ID"), 0, 0xF)[0] == SLVERR, "write of a read-only word")
    expect(regs.read(0x0FF) == (0, SLVERR), "read of an unmapped register")
    expect(regs.write(sec("LIVE_BASE"), 1, 0xF)[0] == SLVERR, "write of the live window")
    expect(regs.write(sec("SHADOW_BASE") + 5, 0x2ABCD, 0x5)[0] == OKAY, "shadow write")
    regs.shadow.write(5, 0x3FFFF, 0x7)
    regs.write(sec("SHADOW_BASE") + 5, 0x00000, 0x2)
    expect(regs.read(sec("SHADOW_BASE") + 5)[0] == 0xFFFF00FF, "byte lane 1 only")
    regs.words[sec("REG_IRQ_STATUS")] = 0x1FFFF
    regs.write(sec("REG_IRQ_STATUS"), 0x0000FFFF, 0x1)
    expect(regs.read(sec("REG_IRQ_STATUS"))[0] == 0x1FF00, "W1C on lane 0")
    regs.words[sec("REG_CLIP_COUNT0")] = 0x1234
    regs.write(sec("REG_CLIP_COUNT0"), 0, 0x8)
    expect(regs.read(sec("REG_CLIP_COUNT0"))[0] == 0, "WC on any lane")
    expect(regs.write(sec("REG_CMD"), 1 << sec("CMD_SWAP"), 0x1)[0] == SLVERR, "swap with class 0")
    swap = 1 << sec("CMD_SWAP") | 1 << sec("CMD_CLASS_LSB")
    expect(regs.write(sec("REG_CMD"), swap | 1, 0x1)[0] == SLVERR, "two commands at once")
    expect(regs.write(sec("REG_CMD"), swap, 0x1) == (OKAY, ("SWAP", 1)), "swap accepted")
    regs.swap_pending = True
    expect(regs.write(sec("REG_CMD"), swap, 0x1)[0] == SLVERR, "swap while pending")
    expect(regs.write(sec("SHADOW_BASE"), 0, 0x7)[0] == SLVERR, "shadow write while pending")
    expect(regs.read(sec("REG_CMD")) == (0, OKAY), "CMD reads zero")
    regs.words[sec("REG_IRQ_STATUS")] = 1 << sec("IRQ_SWAP_DONE")
    expect(not regs.irq, "irq with every cause disabled")
    regs.write(sec("REG_IRQ_ENABLE"), 1 << sec("IRQ_SWAP_DONE"), 0x1)
    expect(regs.irq, "irq with SWAP_DONE enabled and set")
    print("register behaviours agree", file=out)


def test_mmse(out, cable, rate):
    """The MMSE solution's SNR on one cable and rate, checked by running the bit-accurate model."""
    model = generate(cable, rate)
    solution = solve(model)
    codes = coefficient_codes(solution)
    rng = np.random.default_rng(11)
    count = 8000
    far = rng.integers(0, 16, (count, PAIRS))
    txsym = rng.integers(0, 16, (count, PAIRS))
    x = simulate(model, level(far), level(txsym))
    result = Datapath().run(Segment.plain(x, txsym, CoefficientSet(codes)))
    start = Build().flush
    measured = snr_db(result.slicer.error[start:] / 256.0)
    errors = int(np.sum(result.index[start:] != far[start - solution.delay:count - Build().ffe_pre - solution.delay]))
    print(f"{cable} {rate}: predicted {solution.snr_db:.2f} dB, measured {measured:.2f} dB, "
          f"{errors} symbol errors", file=out)
    expect(abs(measured - solution.snr_db) < 1.0, f"{cable} {rate}: SNR off the MMSE prediction")
    expect(solution.snr_db > 25.0, f"{cable} {rate}: MMSE SNR below 25 dB")


def test_cases(out, directory):
    """The committed cases match what the generator writes now."""
    from .cable import main as generate_cases

    directory = Path(directory) / "cases"
    generate_cases([str(directory)])
    names = sorted(p.name for p in directory.glob("*.txt"))
    expect(names, "generator wrote nothing")
    for name in names:
        committed = CASES / name
        expect(committed.exists(), f"{name} is not in dv/tests/cases (run make cases)")
        expect(committed.read_text() == (directory / name).read_text(),
               f"dv/tests/cases/{name} differs from the generator (run make cases)")
        if name.startswith("coef_"):
            codes = read_coefficients(committed)
            expect(all(np.any(codes[n] != 0) for n in RECEIVE), f"{name} leaves a filter empty")
        else:
            header, values = read_cable(committed)
            expect(header.get("shift") and values["il"] and values["echo"] and values["next"] and values["fext"],
                   f"{name} lacks a section")
    print(f"{len(names)} case files match the generator", file=out)


def speed_trace(build, count, halt):
    """A mid-cable run at 400 MBd with the frozen set swapped in before traffic."""
    trace = Trace(params={"THP": 0, "ECHO_TAPS": build.echo_taps, "NEXT_TAPS": build.next_taps})
    trace.resets = list(range(5))
    cycle = 5
    if halt:
        trace.writes.append((cycle, sec("REG_CMD"), 1 << sec("CMD_HALT"), 0x1))
    else:
        # master mode, so that every FFE tap adapts
        trace.writes.append((cycle, sec("REG_CTRL"), sec("CTRL_RESET") | 1 << sec("CTRL_MASTER"), 0xF))
        trace.writes.append((cycle + 1, sec("REG_CMD"), 1 << sec("CMD_HALT"), 0x1))
    cycle = 10
    codes = read_coefficients(CASES / "coef_mid_400.txt")
    for offset, value in window_words(build, codes):
        trace.writes.append((cycle, sec("SHADOW_BASE") + offset, value & 0x3FFFF, 0xF))
        cycle += 1
    command = 1 << sec("CMD_SWAP") | sec("SWAP_RX") << sec("CMD_CLASS_LSB")
    trace.writes.append((cycle, sec("REG_CMD"), command, 0x1))
    model = generate("mid", 400, echo_taps=build.echo_taps, next_taps=build.next_taps)
    rng = np.random.default_rng(2)
    far = rng.integers(0, 16, (count, PAIRS))
    txsym = rng.integers(0, 16, (count, PAIRS))
    x = simulate(model, level(far), level(txsym))
    for i in range(count):
        trace.inputs.append((cycle + 2 + i, 1, pack(x[i], 10), 1, pack(txsym[i], 4)))
    trace.end = cycle + count + 40
    return trace, cycle + 2


def timed_check(trace, build, sequencer=None):
    import time

    from . import adapt
    from .check import Run

    saved = adapt.Sequencer
    if sequencer is not None:
        adapt.Sequencer = sequencer
    try:
        run = Run(trace, build)
        run.replay()
        decisions, txdac = run.expected()
        trace.decisions = {c: w for c, (w, _, _) in decisions.items()}
        trace.txdac = {c: w for c, (w, _, _) in txdac.items()}
        text = format_trace(trace)
        # CPU time of this process, so that other jobs on the machine do not
        # count against the checker
        start = time.process_time()
        passed, report, run = run_check(text, build)
        elapsed = time.process_time() - start
    finally:
        adapt.Sequencer = saved
    return passed, report, run, elapsed


def test_speed(out):
    """Checking time of a frozen run and of runs in which every class adapts."""
    build = Build()
    trace, _ = speed_trace(build, 20000, halt=True)
    passed, report, _, elapsed = timed_check(trace, build)
    print(f"frozen, full size: {report.strip()}\nchecked in {elapsed:.1f} s of CPU time", file=out)
    expect(passed, "the generated frozen trace must pass")
    expect(elapsed < 30.0, f"checking took {elapsed:.1f} s of CPU time")

    # TRACK from the first beat on, with the step table's reset values
    for build, count, limit in ((Build(echo_taps=64, next_taps=32), 30000, 90.0), (Build(), 20000, 240.0)):
        trace, first = speed_trace(build, count, halt=False)
        passed, report, run, elapsed = timed_check(trace, build, selftest_adapt.TrackFrom(first))
        loaded = read_coefficients(CASES / "coef_mid_400.txt")
        moved = {name: int(np.sum((run.live.values[name] >> sec("GUARD_W")).T != loaded[name][:, :values.shape[0]]))
                 for name, values in run.live.values.items()}
        print(f"adapting, echo {build.echo_taps} and NEXT {build.next_taps} taps: {report.strip()}\n"
              f"checked in {elapsed:.1f} s of CPU time, live words moved off the loaded set {moved}", file=out)
        expect(passed, "the generated adapting trace must pass")
        expect(all(moved.values()), "some class did not adapt")
        expect(elapsed < limit, f"checking took {elapsed:.1f} s of CPU time")


TESTS = {"speed": test_speed, "units": test_units, "float": test_float, "checker": test_checker, "regs": test_regs,
         "cases": test_cases, "train": selftest_adapt.test_train, "adapt": selftest_adapt.test_adapt,
         "filtered": selftest_adapt.test_filtered, "twin": selftest_adapt.test_twin,
         "steprule": selftest_steprule.test_steprule}

# One test per cable and rate, so that a known miss excuses no other case
for spec in CABLES:
    for rate in RATES:
        TESTS[f"mmse_{spec.name}_{rate}"] = partial(test_mmse, cable=spec.name, rate=rate)
        TESTS[f"startup_{spec.name}_{rate}"] = partial(selftest_startup.test_startup, cable=spec.name, rate=rate)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", choices=sorted(TESTS))
    parser.add_argument("--out", default="build/model")
    args = parser.parse_args(argv)
    Path(args.out).mkdir(parents=True, exist_ok=True)
    try:
        if args.name == "cases":
            test_cases(sys.stdout, args.out)
        else:
            TESTS[args.name](sys.stdout)
    except (Failure, selftest_adapt.Failure, selftest_startup.Failure) as failure:
        print(f"FAIL {args.name}: {failure}")
        return 1
    print(f"PASS {args.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
