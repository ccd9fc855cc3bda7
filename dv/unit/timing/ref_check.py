#!/usr/bin/env python3
"""Checks the timing reference against the worked figures of the
specification section Timing recovery."""

import math
import sys

from timing_ref import (ACC_MOD, EQUALIZE, FRAC_W, FREQ_LIMIT, GATE, LAT, PAIRS, TRACK, U_DELAY, WAIT, Inputs,
                        TimingRef, scale_round)

failures = []


def check(what, got, want):
    if got != want:
        failures.append(f"{what}: {got}, expected {want}")


def pack(beat, level_w=5):
    word = level = 0
    for p, (index, soft, w) in enumerate(beat):
        word |= ((index << 16) | (soft & 0xFFFF)) << (20 * p)
        level |= (w & ((1 << level_w) - 1)) << (level_w * p)
    return word, level


# The detector example: s(n) = 832 with a(n) = w(n) = 3, d(n - 1) = -128 with w(n - 1) = -5
ref = TimingRef()
first = [(5, -128 - 256 * 5, -5)] * PAIRS
second = [(9, 832, 3)] * PAIRS
ref._beat_terms(Inputs(decision=pack(first)[0]), pack(first)[1])
terms, _ = ref._beat_terms(Inputs(decision=pack(second)[0]), pack(second)[1])
check("pair term of the example", terms[0], (64, True))
check("gate of two levels", GATE, 512)

# Rounding of the gain shifts, half up
check("shift 9 is exact", scale_round(64, 9), 64)
check("shift 0 scales by 2^9", scale_round(3, 0), 3 * 512)
check("0.5 rounds up", scale_round(32, 15), 1)
check("-0.5 rounds up to 0", scale_round(-32, 15), 0)
check("-1.5 rounds up to -1", scale_round(-96, 15), ACC_MOD - 1)
check("-0.75 rounds to -1", scale_round(-3, 11), ACC_MOD - 1)

# 100 ppm: T of about 1,678 from I near 214,800 at KI_SHIFT 16
check("T at 100 ppm", scale_round(214784, 16), 1678)
check("100 ppm in accumulator units", round(1e-4 * (1 << 24)), 1678)
check("lock frequency limit of 1/16 code per symbol", FREQ_LIMIT / (1 << FRAC_W), 1 / 16)
check("lock frequency limit about 490 ppm", round(FREQ_LIMIT / (1e-6 * (1 << 24)), -1), 490)
check("largest offset at KI_SHIFT 29 holds 100 ppm", 2.0 ** (23 - 29) >= 0.0128, True)
check("largest offset at KI_SHIFT 30 does not", 2.0 ** (23 - 30) >= 0.0128, False)


# Slope of z near the optimum, raised cosine of 25 % roll-off, PAM16 on four pairs
def pulse(t, roll_off=0.25):
    if abs(t) < 1e-12:
        return 1.0
    x = 2 * roll_off * t
    sinc = math.sin(math.pi * t) / (math.pi * t)
    return sinc * math.cos(math.pi * roll_off * t) / (1 - x * x)


delta = 1e-3
tau = delta / 128
slope = 4 * 85 * 256 * (pulse(1 + tau) - pulse(tau - 1)) / delta
check("slope of z near -1,280 per code", -1330 < slope < -1230, True)
kp = -slope / 256 * 2 ** -8
ki = -slope / 256 * 2 ** -16
check("natural frequency about 0.009 rad per symbol", round(math.sqrt(ki), 3), 0.009)
check("damping about 1.1", round(kp / (2 * math.sqrt(ki)), 1), 1.1)
check("code step every 78 symbols at 100 ppm", round(1 / 0.0128), 78)

# The step of decision n shows on phase_code from U + 1 = T0(n + 8) + 17. The
# beat in cycle 10 is the first after reset, so the loop starts after its U.
def first_steps(second_soft, state=TRACK, since=15, hold_live=1):
    ref = TimingRef(hold_live=hold_live)
    codes = []
    beats = {10: [(8, 256 + 384, 1)] * PAIRS, 11: [(8, second_soft, -1)] * PAIRS}
    for cycle in range(40):
        level = pack(beats.get(cycle + 1, beats[10]))[1]
        word = pack(beats[cycle])[0] if cycle in beats else 0
        out = ref.step(Inputs(reset=int(cycle == 0), state=state if cycle >= since else 0, kp=0,
                              ki=31, slc_valid=int(cycle in beats), decision=word, level=level))
        codes.append(out.phase_code)
    return codes, [c for c in range(1, 40) if codes[c] != codes[c - 1]]


codes, moved = first_steps(256)
check("decision cycle to update cycle U", LAT + U_DELAY, 16)
check("first phase step (beat in cycle 11, U in 15)", moved, [16])
check("phase of z = 4 * 384 at KP_SHIFT 0", codes[16], (4 * 384 << 9) >> FRAC_W)
# In EQUALIZE the phase waits for WAIT open eyes in a row
check("no step in EQUALIZE before the settling", first_steps(256, EQUALIZE, since=9)[1], [])
check("the same without a live hold", first_steps(256, EQUALIZE, since=9, hold_live=0)[1], [16])
check("no step from decisions sliced on PAM16 before EQUALIZE", first_steps(256, EQUALIZE)[1], [])


# Beats from cycle 10 on, open and alternating so that z is never 0. The beat
# in cycle 10 was sliced before EQUALIZE, so the run of open eyes starts with
# the beat in cycle 11 (U in 15), and the beat WAIT cycles later is the first
# the loop takes.
def settle_steps(state=EQUALIZE, closed_at=None, since=9):
    ref = TimingRef()
    codes = []
    patterns = ([(8, 256 + 384, 1)] * PAIRS, [(8, 256, -1)] * PAIRS)
    for cycle in range(WAIT + 200):
        beat = patterns[cycle % 2]
        if cycle == closed_at:
            beat = [(8, 256 + GATE, -1)] * PAIRS
        level = pack(patterns[(cycle + 1) % 2])[1]
        word = pack(beat)[0] if cycle >= 10 else 0
        out = ref.step(Inputs(reset=int(cycle == 0), state=state if cycle >= since else 0, kp=0, ki=31,
                              slc_valid=int(cycle >= 10), decision=word, level=level))
        codes.append((out.phase_code, out.settled))
    moved = [c for c in range(1, len(codes)) if codes[c][0] != codes[c - 1][0]]
    settled = [c for c in range(1, len(codes)) if codes[c][1] and not codes[c - 1][1]]
    return moved[:1], settled


check("first step after the settling", settle_steps(), ([16 + WAIT], [16 + WAIT]))
# A d of two levels in cycle 100 closes the eyes of that beat and the next
check("a closed eye restarts the settling", settle_steps(closed_at=100), ([16 + WAIT + 91], [16 + WAIT + 91]))
check("TRACK takes the first beat", settle_steps(TRACK, since=15), ([16], [16]))
# d of exactly two levels on the second beat closes the eye, which only EQUALIZE checks
check("a closed eye is not taken in EQUALIZE", first_steps(256 + GATE, EQUALIZE)[1], [])
check("nor checked in TRACK", first_steps(256 + GATE)[1], [16])

# Master mode loads the code one cycle later
ref = TimingRef()
ref.step(Inputs(reset=1))
ref.step(Inputs(master=1, code=93))
check("master code one cycle later", ref.step(Inputs(master=1, code=5)).phase_code, 93)
check("accumulator fraction bits", FRAC_W, 17)

for failure in failures:
    print("FAIL:", failure)
if failures:
    sys.exit(1)
print("PASS")
