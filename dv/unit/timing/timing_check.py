#!/usr/bin/env python3
"""Replays a tb_timing trace through the reference, compares every output of
every cycle, and judges the closed-loop runs against their targets."""

import argparse
import math
import sys

from timing_ref import PHASE_W, Inputs, TimingRef, UndefinedDetector

PHASES = 1 << PHASE_W


def read_trace(path):
    header = {}
    rows = []
    with open(path) as trace:
        for line in trace:
            words = line.split()
            if not words:
                continue
            if words[0] == "#":
                for word in words[1:]:
                    if "=" in word:
                        name, value = word.split("=", 1)
                        header[name] = int(value)
                    else:
                        header["mode"] = word
                continue
            if words[0] == "E":
                return header, rows, True
            if words[0] != "T" or len(words) != 27:
                raise SystemExit(f"{path}: bad trace line: {line.strip()}")
            values = [int(w, 16) for w in words[1:26]]
            rows.append((values, None if words[26] == "-" else int(words[26])))
    return header, rows, False


def compare(header, rows, limit=20):
    ref = TimingRef(thp=header.get("thp", 0), hold_live=header.get("hold_live", 0))
    errors = []
    outputs = []
    for cycle, (values, _) in enumerate(rows):
        (reset, valid, state, master, pairs, kp, ki, code, window, decision, level, gear, gain,
         lock_mse, mse, acq_limit, block, lock_restart, phase, lock, lost, ovf, settled, want, retries) = values
        inputs = Inputs(reset=reset, master=master, pairs=pairs, kp=kp, ki=ki, code=code,
                        window=window, state=state, slc_valid=valid, decision=decision,
                        level=level, gear=gear, gain_gears=gain, lock_mse=lock_mse, mse=mse,
                        acq_limit=acq_limit, retry_block=block, lock_restart=lock_restart)
        try:
            expect = ref.step(inputs)
        except UndefinedDetector as error:
            raise SystemExit(f"FAIL: stimulus error, {error}")
        got = (phase, lock, lost, ovf, settled, want, retries)
        expected = (expect.phase_code, expect.lock, expect.lost, expect.ovf, expect.settled,
                    expect.retry_want, expect.retries)
        outputs.append(got)
        if got != expected and len(errors) < limit:
            errors.append(f"cycle {cycle}: phase_code, lock, lost, ovf, settled, retry wanted, retries "
                          f"{got}, expected {expected}")
        elif got != expected:
            errors.append(None)
    return ref.stats, errors, outputs


def judge_closed(header, rows, outputs, lock_within=12000):
    """Targets of the closed-loop runs: lock, residual error, frequency, wraps."""
    problems = []
    rate = header["rate"]
    ppm = header["ppm"]
    step_cycle = header.get("step_cycle", 0)
    loop_start = header["loop_start"]
    decisions = [(c, truth / 1024.0) for c, (_, truth) in enumerate(rows) if truth is not None]
    lock_cycles = [c for c, out in enumerate(outputs) if out[1]]
    lost_cycles = [c for c, out in enumerate(outputs) if out[2]]
    cycles_per_beat = rate + 1
    report = {}

    # Lock within 12,000 symbols of the loop start (or as given), and held at the end
    first_lock = lock_cycles[0] if lock_cycles else None
    report["first_lock_symbols"] = None if first_lock is None else \
        (first_lock - loop_start) // cycles_per_beat
    if first_lock is None or first_lock - loop_start > lock_within * cycles_per_beat:
        problems.append(f"no lock within {lock_within:,} symbols (first lock {report['first_lock_symbols']})")
    if not outputs[-1][1]:
        problems.append("not locked at the end")

    # No lock loss while tracking the offset alone
    if step_cycle == 0 and first_lock is not None:
        late = [c for c in lost_cycles if c > first_lock]
        if late:
            problems.append(f"lock lost at cycle {late[0]} with no phase step")

    # Residual timing error over the last third
    tail = [e for c, e in decisions if c >= len(rows) * 2 // 3]
    rms = math.sqrt(sum(e * e for e in tail) / len(tail))
    mean = sum(tail) / len(tail)
    report["rms_codes"] = round(rms, 3)
    report["mean_codes"] = round(mean, 3)
    if rms > 2.0 or abs(mean) > 1.0:
        problems.append(f"residual timing error rms {rms:.2f} mean {mean:.2f} codes")

    # The code follows the offset, measured from the middle or from 4,000
    # symbols after a step, and wraps
    codes = [out[0] for out in outputs]
    unwrapped = [0]
    for before, after in zip(codes, codes[1:]):
        step = (after - before + PHASES // 2) % PHASES - PHASES // 2
        unwrapped.append(unwrapped[-1] + step)
    wraps = sum(1 for before, after in zip(codes, codes[1:]) if abs(after - before) > PHASES // 2)
    report["wraps"] = wraps
    half = len(codes) // 2
    if step_cycle:
        half = max(half, step_cycle + 4000 * cycles_per_beat)
    slope = (unwrapped[-1] - unwrapped[half]) / ((len(codes) - 1 - half) / cycles_per_beat)
    expected = -ppm * 1e-6 * PHASES
    report["codes_per_symbol"] = round(slope, 5)
    if ppm and abs(slope - expected) > 0.05 * abs(expected):
        problems.append(f"code moves {slope:.5f} per symbol, offset needs {expected:.5f}")
    if abs(ppm) >= 100 and wraps < 2:
        problems.append(f"phase accumulator wrapped {wraps} times, expected at least 2")

    # A phase step is taken out within 2,000 symbols
    if step_cycle:
        if not any(c < step_cycle for c in lock_cycles):
            problems.append("not locked before the phase step")
        settle = step_cycle + 2000 * cycles_per_beat
        after = [e for c, e in decisions if settle <= c < settle + 1000 * cycles_per_beat]
        before = [e for c, e in decisions if step_cycle <= c < step_cycle + 50 * cycles_per_beat]
        report["error_after_step"] = round(sum(abs(e) for e in before) / max(1, len(before)), 2)
        report["error_2000_later"] = round(sum(abs(e) for e in after) / max(1, len(after)), 2)
        if not after or report["error_2000_later"] > 1.5:
            problems.append(f"phase step not taken out: mean error {report['error_2000_later']} codes")
        if report["error_after_step"] < abs(header["step"]) / 2:
            problems.append("the phase step did not reach the sampler")
    return problems, report


def judge_spin(outputs):
    """A loop that turns the phase or slips must never show lock."""
    locked = [c for c, out in enumerate(outputs) if out[1]]
    codes = [out[0] for out in outputs]
    wraps = sum(1 for before, after in zip(codes, codes[1:]) if abs(after - before) > PHASES // 2)
    report = {"lock_cycles": len(locked), "wraps": wraps}
    problems = [f"lock claimed in cycle {locked[0]} while the phase turns"] if locked else []
    return problems, report


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("trace")
    parser.add_argument("--min", action="append", default=[], metavar="STAT=COUNT",
                        help="least count of a reference event the run must show")
    parser.add_argument("--lock-within", type=int, default=12000, metavar="SYMBOLS",
                        help="symbols from the loop start to the first lock")
    parser.add_argument("--no-lock", action="store_true",
                        help="closed loop beyond the lock limits: lock must never rise")
    args = parser.parse_args()

    header, rows, complete = read_trace(args.trace)
    if not complete:
        raise SystemExit(f"FAIL: {args.trace} ends early")
    stats, errors, outputs = compare(header, rows)
    print(f"{args.trace}: {len(rows)} cycles, events {stats}")
    failed = False
    if errors:
        for error in errors:
            if error:
                print("ERROR", error)
        print(f"FAIL: {len(errors)} cycles differ from the reference")
        failed = True
    for need in args.min:
        name, count = need.split("=")
        if stats.get(name, 0) < int(count):
            print(f"FAIL: only {stats.get(name, 0)} {name}, the case needs {count}")
            failed = True
    if header.get("mode") == "closed" and args.no_lock:
        problems, report = judge_spin(outputs)
        print(f"closed loop: {report}")
        for problem in problems:
            print("FAIL:", problem)
        failed = failed or bool(problems)
    elif header.get("mode") == "closed":
        problems, report = judge_closed(header, rows, outputs, args.lock_within)
        print(f"closed loop: {report}")
        for problem in problems:
            print("FAIL:", problem)
        failed = failed or bool(problems)
    if failed:
        sys.exit(1)
    print("PASS")


if __name__ == "__main__":
    main()
