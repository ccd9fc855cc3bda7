"""Float study of the start-up turns: slave acquisition, held frequency and the master's receive phase.

Usage: python3 -m dv.model.turns [--cables short,mid,long] [--rates 400,200] [--offsets 16]
                                 [--limit 49152] [--beats 131072] [--jobs 2]
"""

import argparse
import sys
import time
from functools import lru_cache
from multiprocessing import Pool

import numpy as np

from .cable import PHASES, generate
from .mmse import solve
from .params import AGGRESSORS, PAIRS, Build, sec
from .regs import (FFE_INIT_RESET, GAIN_GEARS_RESET, GEAR_LEN_RESET, LOCK_MSE_RESET, MSE_LEAK_RESET,
                   STEP_TABLE_RESET, RegisterFile)
from .sequencer import gear_of
from .timing import CODE_SHIFT, TimingLoop, detector, frequency

PAM2 = 2 * sec("PAM2_HIGH_IDX") - 15
SOFT_ONE = 1 << sec("SOFT_FRAC")
RESET = RegisterFile()
KP_SHIFT = RESET.get("TIMING_CFG", "KP_SHIFT")
KI_SHIFT = RESET.get("TIMING_CFG", "KI_SHIFT")
TIMING_PAIRS = RESET.get("TIMING_CFG", "PAIRS")
WINDOW = RESET.get("LOCK_CFG", "WINDOW")
LOCK_MSE = LOCK_MSE_RESET[0] / 65536
FFE_STEPS = STEP_TABLE_RESET["ffe"][1]
DFE_STEPS = STEP_TABLE_RESET["dfe"][1]
GEAR_LENGTH = GEAR_LEN_RESET[1]
# decision to phase update, SEC_TIMING_UPDATE cycles
UPDATE_CYCLES = sec("TIMING_UPDATE")
PPMS = (0, 100, -100)
AVERAGES = (4096, 16384, 32768)
CANCEL_TURNS = (65536, 98304)
ROUND_TRIPS = 8


@lru_cache(maxsize=None)
def responses(cable, rate):
    """Far-end responses R[victim, source, code, tap] in ADC LSB per level, and the noise rms."""
    model = generate(cable, rate)
    taps = model.il.shape[2]
    table = np.zeros((PAIRS, PAIRS, PHASES, taps))
    for p in range(PAIRS):
        table[p, p] = model.il[p]
        for s, q in enumerate(AGGRESSORS[p]):
            table[p, q, :, :model.fext.shape[2]] = model.fext[3 * p + s]
    return table, np.sqrt(model.noise_variance)


@lru_cache(maxsize=None)
def phase_curve(cable, rate):
    """Worst pair's MMSE SNR in dB at every code of the symbol."""
    model = generate(cable, rate)
    return tuple(solve(model, phase).snr_db for phase in range(PHASES))


def acquire(cable, rate, start, ppm, limit=0, beats=131072, tail=max(AVERAGES), seed=1):
    """One receiver training on the partner's PAM2 from a start phase in codes, with its sampling
    clock ppm off, until lock plus tail beats. The timing loop moves the sampling phase only and
    retries as the acquisition rules give, with the MSE rule at the deadline."""
    table, noise = responses(cable, rate)
    taps = table.shape[3]
    build = Build()
    pre, ffe_taps, dfe_taps = build.ffe_pre, build.ffe_taps, build.dfe_taps
    latency = UPDATE_CYCLES * rate // 400
    rng = np.random.default_rng(seed)
    margin = 2048
    symbols = PAM2 * rng.choice((-1.0, 1.0), (PAIRS, beats + 2 * margin))
    noises = rng.normal(0.0, noise, (beats, PAIRS))
    drift = ppm * 1e-6 * PHASES

    x = np.zeros((beats + ffe_taps, PAIRS))
    hat = np.zeros((beats + dfe_taps, PAIRS))
    soft = np.zeros((beats, PAIRS), dtype=np.int64)
    level = np.zeros((beats, PAIRS), dtype=np.int64)
    ffe = np.zeros((PAIRS, ffe_taps))
    dfe = np.zeros((PAIRS, dfe_taps))
    ffe[:, pre] = FFE_INIT_RESET / (1 << sec("FFE_COEF_FRAC"))
    loop = TimingLoop()
    mse = np.zeros(PAIRS)
    hold = None
    queue = []
    unwrapped = code = 0
    attempt_start = 0
    result = dict(settle=None, lock=None, attempts=[0], retries=0, theta=[], integral=[])

    for b in range(beats):
        # sampling phase: start, clock offset and the loop's unwrapped code
        step = (loop.code - code + PHASES // 2) % PHASES - PHASES // 2
        unwrapped += step
        code = loop.code
        theta = int(round(start + drift * b)) + unwrapped
        whole, fraction = divmod(theta, PHASES)
        first = margin + b + whole
        window = symbols[:, first - taps + 1:first + 1][:, ::-1]
        x[ffe_taps + b] = np.einsum("pqk,qk->p", table[:, :, fraction], window) + noises[b]

        # decision n on samples up to n + pre
        n = b - pre
        if n < 0:
            continue
        gear = gear_of(b - attempt_start, GEAR_LENGTH)
        gain_only = gear < GAIN_GEARS_RESET
        span = x[ffe_taps + n + pre - ffe_taps + 1:ffe_taps + n + pre + 1][::-1]
        own = hat[dfe_taps + n - dfe_taps:dfe_taps + n][::-1]
        z = np.einsum("pk,kp->p", ffe, span) - np.einsum("pk,kp->p", dfe, own)
        decided = np.where(z >= 0, PAM2, -PAM2)
        hat[dfe_taps + n] = decided
        error = z - decided
        mse += (error ** 2 - mse) * 2.0 ** -MSE_LEAK_RESET
        soft[n] = np.round(z * SOFT_ONE)
        level[n] = decided

        # sign-error LMS with the EQUALIZE steps of this gear
        sign = np.where(error >= 0, 1.0, -1.0)
        if gain_only:
            ffe[:, pre] -= sign * span[pre] * 2.0 ** -FFE_STEPS[gear]
        else:
            ffe -= sign[:, None] * span.T * 2.0 ** -FFE_STEPS[gear]
            dfe += sign[:, None] * own.T * 2.0 ** -DFE_STEPS[gear]
        if hold is not None:
            ffe[:, pre - 1] = hold

        # the loop takes decision n UPDATE_CYCLES later
        queue.append(n)
        if len(queue) <= latency or n < 1:
            continue
        m = queue.pop(0)
        quiet = bool(np.all(mse < LOCK_MSE))
        deadline = limit and loop.tries >= limit and (not loop.settled or not quiet)
        if loop.retry_wanted(True, 0) or deadline:
            loop.retry(loop.accumulator, loop.move)
            ffe[...] = 0
            ffe[:, pre] = FFE_INIT_RESET / (1 << sec("FFE_COEF_FRAC"))
            dfe[...] = 0
            hold = None
            attempt_start = b + 1
            result["attempts"].append(attempt_start)
            result["retries"] += 1
            result["settle"] = result["lock"] = None
            continue
        closed = gear_of(b - attempt_start, GEAR_LENGTH) < GAIN_GEARS_RESET
        z_int = None if closed else detector(TIMING_PAIRS, soft[m], level[m], level[m], soft[m - 1],
                                             level[m - 1], level[m - 1], gate=True)
        loop.end_of_cycle(True, False, 0, WINDOW, z_int, KP_SHIFT, KI_SHIFT, present=True,
                          open_eye=z_int is not None, equalize=True, quiet=quiet, attempt=True, arrived=True)
        if loop.settled and hold is None:
            hold = ffe[:, pre - 1].copy()
            result["settle"] = b
        if loop.lock and result["lock"] is None:
            result["lock"] = b
        if result["lock"] is not None:
            result["theta"].append(theta)
            result["integral"].append(frequency(loop.integral))
            if len(result["theta"]) >= tail:
                break
    result["beats"] = b + 1
    result["drift"] = drift
    return result


def held_drift(result, average, turn):
    """Phase drift in codes over a turn with the integral term held at its mean over the last beats."""
    held = np.mean(result["integral"][-average:]) / (1 << CODE_SHIFT)
    return (held + result["drift"]) * turn


def settled_phase(result, average=1024):
    """Mean sampling phase over the last beats, in codes within the symbol."""
    return int(round(np.mean(result["theta"][-average:]))) % PHASES


def run_case(case):
    kind, cable, rate, start, ppm, limit, beats = case
    began = time.time()
    tail = max(AVERAGES) if kind == "slave" else 2048
    result = acquire(cable, rate, start, ppm, limit, beats, tail)
    result["seconds"] = time.time() - began
    return case, result


def attempt_length(result):
    """Beats from the start of the attempt that locked to its lock."""
    return result["lock"] - result["attempts"][-1]


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cables", default="short,mid,long")
    parser.add_argument("--rates", default="400,200")
    parser.add_argument("--offsets", type=int, default=16)
    parser.add_argument("--limit", type=int, default=49152, help="acquisition deadline in decisions, 0 for none")
    parser.add_argument("--beats", type=int, default=131072, help="acquisition turn length")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args(argv)

    lines = [(c, int(r)) for c in args.cables.split(",") for r in args.rates.split(",")]
    cases = [("slave", c, r, PHASES * k // args.offsets, ppm, args.limit, args.beats)
             for c, r in lines for k in range(args.offsets) for ppm in PPMS]
    cases += [("master", c, r, PHASES * k // ROUND_TRIPS, 0, args.limit, args.beats)
              for c, r in lines for k in range(ROUND_TRIPS)]
    with Pool(args.jobs) as pool:
        results = pool.map(run_case, cases, chunksize=1)

    missed = []
    print("slave acquisition: worst over start phases and 0, +-100 ppm; drift in codes over a CANCEL turn")
    print("line      lock  attempt settle  retries  none  " + "  ".join(
        f"{t // 1024}k/{w}" for t in CANCEL_TURNS for w in AVERAGES))
    for cable, rate in lines:
        found = [(case, r) for case, r in results if case[0] == "slave" and case[1:3] == (cable, rate)]
        missed.extend(f"{cable} {rate} from {case[3]} at {case[4]:+d} ppm (settled {r['settle'] is not None})"
                      for case, r in found if r["lock"] is None)
        found = [r for _, r in found]
        locked = [r for r in found if r["lock"] is not None]
        if not locked:
            print(f"{cable:5s} {rate}  no lock in {len(found)} runs")
            continue
        drifts = [max(abs(held_drift(r, w, t)) for r in locked) for t in CANCEL_TURNS for w in AVERAGES]
        settles = [r["settle"] - r["attempts"][-1] for r in locked]
        print(f"{cable:5s} {rate}  {max(r['lock'] for r in locked):6d}  {max(map(attempt_length, locked)):6d}  "
              f"{max(settles):6d}  "
              f"{max(r['retries'] for r in found):5d}  {len(found) - len(locked):4d}  "
              + "  ".join(f"{d:7.2f}" for d in drifts))

    for text in missed:
        print("  no lock:", text)

    print("\nmaster receive phase: round trip at eighths of a symbol")
    print("line      lock  retries  phases                             SNR at them (dB)       best")
    for cable, rate in lines:
        found = [(case[3], r) for case, r in results if case[0] == "master" and case[1:3] == (cable, rate)]
        curve = phase_curve(cable, rate)
        phases = [settled_phase(r) if r["lock"] is not None else None for _, r in found]
        snrs = " ".join("  -- " if p is None else f"{curve[p]:5.1f}" for p in phases)
        codes = " ".join("  --" if p is None else f"{p:4d}" for p in phases)
        locks = [r["lock"] for _, r in found if r["lock"] is not None]
        print(f"{cable:5s} {rate}  {max(locks) if locks else -1:6d}  {max(r['retries'] for _, r in found):5d}  "
              f"{codes}  {snrs}  {max(curve):5.1f} at {int(np.argmax(curve))}")
    print(f"\n{len(cases)} runs, {sum(r['seconds'] for _, r in results):.0f} s of simulation")
    return 0


if __name__ == "__main__":
    sys.exit(main())
