"""Slicer SNR of a THP trace in TRACK against the floating-point twin of its receiver.

The trace is replayed through the model as dv.model.check does. From the
receive swap on, the twin runs the FFE and the modulo slicer with every value
real, from the swapped-in FFE with the first precursor held at FFE_HOLD, and
updates the whole FFE at once on its own error sign with the TRACK shift. It
takes the canceller output and the FEXT term from the model, so the two
errors differ by the FFE's arithmetic and update timing alone. The model's
SNR must stay within 0.5 dB of the twin's on every pair, over the second half
of the stretch. The decided and sent levels that the testbench wrote give
both symbol error counts.
"""

import argparse
import io
import sys

import numpy as np

from .check import TraceError, build_from, check, read_trace
from .float_thp import fold
from .mmse import read_coefficients
from .params import PAIRS, sec
from .sequencer import TRACK

SLICE_FRAC = sec("SLICE_FRAC")
GUARD = sec("GUARD_W")
COEF_W = sec("COEF_W")
# tap times residual code, to level units
Z_SCALE = 2.0 ** -(sec("FFE_SHIFT") + SLICE_FRAC)
STEP_P = sec("STEP_P_FFE")
SIGNAL_POWER = 85.0
SNR_SPAN_DB = 0.5
# The swap wavefront and the first updates of the new set
SETTLE = 2048
MIN_DECISIONS = 32768


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def last_write(trace, address, before=None):
    """(cycle, data) of the last write to address, or None."""
    found = None
    for cycle, where, data, _ in trace.writes:
        if where == address and (before is None or cycle < before):
            found = (cycle, data)
    return found


def swap_cycle(trace, after):
    """Cycle of the first receive swap command after cycle after."""
    for cycle, where, data, _ in sorted(trace.writes):
        swap = (data >> sec("CMD_SWAP")) & 1
        kind = (data >> sec("CMD_CLASS_LSB")) & 3
        if where == sec("REG_CMD") and cycle > after and swap and kind & sec("SWAP_RX"):
            return cycle
    return None


def ffe_shift(trace):
    """The TRACK shift of the FFE's gear 0, from the last write of its step word."""
    row = sec("REG_STEP0") + 2 * (3 * 3 + 2)
    write = last_write(trace, row)
    return (write[1] & 0x1F) if write else None


def twin_run(engine, ffe, hold_tap, shift, first, last):
    """Twin errors and folded levels for decisions first to last - 1."""
    pad, pre = engine.pad, engine.build.ffe_pre
    taps = ffe.shape[1]
    residual = engine.residual.astype(float)
    fext = (engine.partial - engine.fext_tail).astype(float) / (1 << SLICE_FRAC)
    count = last - first
    error = np.zeros((count, PAIRS))
    levels = np.zeros((count, PAIRS))
    step = 2.0 ** (STEP_P - shift - GUARD)
    ffe = ffe.astype(float).copy()
    ffe[:, pre - 1] = hold_tap
    for i, n in enumerate(range(first, last)):
        span = residual[pad + n + pre - taps + 1:pad + n + pre + 1][::-1]
        z = np.einsum("pk,kp->p", ffe, span) * Z_SCALE + fext[pad + n]
        _, f, a = fold(z)
        error[i] = f - a
        levels[i] = a
        ffe -= np.where(f - a >= 0, 1.0, -1.0)[:, None] * span.T * step
        ffe[:, pre - 1] = hold_tap
    return error, levels


def align(model_index, far_index):
    """Offset k with far row r holding decision r + k, or None."""
    probe = far_index[:256]
    for k in range(len(model_index) - len(probe) + 1):
        if np.array_equal(model_index[k:k + len(probe)], probe):
            return k
    return None


def snr_db(error):
    return 10 * np.log10(SIGNAL_POWER / np.maximum(np.mean(error ** 2, axis=0), 1e-30))


def compare(trace, engine, set_path, far_path, out=sys.stdout):
    build = engine.build
    count = engine.decisions
    slicer_cycles = np.array(engine.t0[build.ffe_pre:build.ffe_pre + count]) + 10
    entry = max(cycle for cycle, state in engine.timeline if state == TRACK)
    leave = min((cycle for cycle, _ in engine.timeline if cycle > entry), default=engine.stop + 1)
    swap = swap_cycle(trace, entry)
    if swap is None:
        return ["no receive swap in TRACK"]
    hold = last_write(trace, sec("REG_FFE_HOLD"), swap)
    shift = ffe_shift(trace)
    if hold is None or shift is None:
        return ["no FFE_HOLD or FFE TRACK step written before the swap"]
    hold_tap = signed(hold[1], COEF_W)
    first = int(np.argmax(slicer_cycles > swap)) + SETTLE
    last = int(np.searchsorted(slicer_cycles, leave))
    if last - first < 2 * MIN_DECISIONS:
        return [f"only {last - first} TRACK decisions after the swap, {2 * MIN_DECISIONS} are needed"]

    ffe = np.asarray(read_coefficients(set_path, build)["ffe"], dtype=float)
    twin_error, twin_levels = twin_run(engine, ffe, hold_tap, shift, first, last)
    rows = slice(engine.pad + first, engine.pad + last)
    model_error = engine.error[rows] / (1 << sec("SOFT_FRAC"))
    window = slice((last - first) // 2, last - first)
    model_snr, twin_snr = snr_db(model_error[window]), snr_db(twin_error[window])

    far = np.loadtxt(far_path, dtype=np.int64, comments="#", ndmin=2)
    far_index, sent = far[:, :PAIRS], far[:, PAIRS:]
    model_index = engine.index[first:last]
    offset = align(model_index, far_index)
    failures = []
    print(f"{last - first} TRACK decisions after the swap, figures over the last {window.stop - window.start}, "
          f"FFE shift {shift}, first precursor held at {hold_tap}", file=out)
    if offset is None:
        failures.append("the decisions the testbench wrote are not in the model's stretch")
        model_errors = twin_errors = [None] * PAIRS
        compared = 0
    else:
        decisions = np.arange(window.start, min(window.stop, offset + len(sent)))
        decisions = decisions[decisions >= offset]
        truth = sent[decisions - offset]
        compared = len(decisions)
        model_errors = np.sum(2 * model_index[decisions] - 15 != truth, axis=0)
        twin_errors = np.sum(twin_levels[decisions] != truth, axis=0)
        if compared == 0:
            failures.append("no decision of the testbench's record falls in the compared window")
    print(f"pair  SNR model / twin (dB)   symbol errors model / twin in {compared}", file=out)
    for p in range(PAIRS):
        print(f"  {p}   {model_snr[p]:6.2f} / {twin_snr[p]:6.2f}        {model_errors[p]} / {twin_errors[p]}", file=out)
        if abs(model_snr[p] - twin_snr[p]) > SNR_SPAN_DB:
            failures.append(f"pair {p}: SNR {model_snr[p]:.2f} dB, twin {twin_snr[p]:.2f} dB")
    return failures


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("trace")
    parser.add_argument("far", help="decided indices and sent levels written by the testbench")
    parser.add_argument("set", help="the coefficient case swapped in")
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
    try:
        failures = compare(trace, engine, args.set, args.far)
    except OSError as error:
        print(f"ERROR {error}")
        return 2
    for failure in failures:
        print(f"FAIL {failure}")
    if not failures:
        print("PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
