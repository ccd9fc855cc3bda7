#!/usr/bin/env python3
"""Writes one training feedback test case for sec_slicer in the THP build:
per-cycle stimulus and expected outputs for tb_train_fb.sv. The reference
follows the specification cycle by cycle: which coefficient each tap uses,
when an update lands, the dithered step, PAM2 decisions without a fold and
the frozen set read over the coefficient bus."""

import argparse
import random
import sys

from thp_ref import PAIRS, decide, sec
from train_fb_ref import POINT, STOP, TAPS, coef, dither_seed, nine_times, update

FFE_OUT_W = sec("FFE_OUT_W")
TAIL_W = sec("THP_SLICE_W")
Z_W = sec("THP_Z_W")
UNFOLD_W = sec("UNFOLD_W")
COEF_W = sec("COEF_W")
FRAC = sec("SLICE_FRAC")
OFS_TRAIN = 0xD80
RD_LAT = sec("COEF_RD_LAT")
LEVEL = 1 << FRAC
RESET_CYCLES = 4
FIRST_BEAT = 6
INIT_CYCLE = 4
DEC_OFFSET = 3
OUT_OFFSET = 4
UPDATE_OFFSET = 5
MID_RESET_CYCLES = 3
WARMUP = 40
# Decisions this far short of the flush keep u = 0, so their sign is positive
HELD_UNTIL = sec("ECHO_TAPS") + sec("FLUSH_EXTRA") + sec("FFE_PRE") - max(TAPS, sec("FEXT_TAPS") + 1)

CHECK_VALID, CHECK_LEVEL, CHECK_OUT, CHECK_READ, CHECK_OVF = 1, 2, 4, 8, 16

# Update shifts drawn at random: a spread over the whole range, or the
# dithered shifts of the class 4 gears in EQUALIZE (18 to 27)
SPREAD = [31, 8, 10, 12, 14, 16, 18, 19, 20, 21, 22, 24, 26, 28, 30]
GEARS = [18, 21, 22, 23, 24, 25, 26, 27]
CASES = {"train_fb_400": (0, SPREAD), "train_fb_200": (1, SPREAD), "train_fb_gears_400": (0, GEARS)}


def hexfield(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (i * width)
    return f"{word:x}"


class Case:

    def __init__(self, name, seed, symbols):
        self.rate, self.shifts = CASES[name]
        self.step = 2 if self.rate else 1
        self.rng = random.Random(seed)
        self.symbols = symbols
        self.counts = {"updates": 0, "gated": 0, "saturations": 0, "inits": 0, "pam2": 0,
                       "pam16": 0, "tap1_flip": 0, "dithered": 0}

    def beat(self, n):
        return FIRST_BEAT + self.step * n

    def plan(self):
        """Segments of the decision stream and the cycle-level controls"""
        n_all = self.symbols
        self.reset_at = (2 * n_all) // 3
        self.reset_window = (self.beat(self.reset_at), self.beat(self.reset_at) + MID_RESET_CYCLES - 1)
        restart = self.reset_at
        while self.beat(restart) <= self.reset_window[1]:
            restart += 1
        self.restart = restart
        self.end_cycle = self.beat(n_all) + 40

        # PAM2 outside the warm-ups, with a short PAM16 stretch in the middle
        self.pam16_stretch = (n_all // 3, n_all // 3 + 30)
        # Updates gated off by the state, then a saturating burst and an INIT
        self.gated = (n_all // 4, n_all // 4 + 60)
        self.burst = (n_all // 2, n_all // 2 + 6)
        self.init_at = n_all // 2 + 40

    def pam2_of(self, n):
        if n < WARMUP or self.restart <= n < self.restart + WARMUP:
            return False
        if self.reset_at <= n < self.restart:
            return False
        return not (self.pam16_stretch[0] <= n < self.pam16_stretch[1])

    def in_reset(self, c):
        low, high = self.reset_window
        return c < RESET_CYCLES or low <= c <= high

    def run(self):
        rng = self.rng
        self.plan()
        total = self.end_cycle
        step = self.step
        beats = {}
        for n in range(self.symbols):
            if not self.in_reset(self.beat(n)):
                beats[self.beat(n)] = n

        # Control per cycle
        pam2_at = {}
        equalize_at = {}
        for c in range(total + 8):
            pam2_at[c] = 0
            equalize_at[c] = 1
        for n in range(self.symbols):
            for c in range(self.beat(n) + 2, self.beat(n) + 2 + step):
                pam2_at[c] = int(self.pam2_of(n))
        for n in range(self.gated[0], self.gated[1]):
            for c in range(self.beat(n) + UPDATE_OFFSET - 1, self.beat(n) + UPDATE_OFFSET - 1 + step):
                equalize_at[c] = 0

        inits = {INIT_CYCLE, self.beat(self.init_at) + 1}
        live = [[0] * TAPS for _ in range(PAIRS)]
        rho = [dither_seed(p) for p in range(PAIRS)]
        # Coefficients as they stand from each cycle on, recorded at every change.
        # The power-up INIT at INIT_CYCLE clears whatever storage held.
        history = [{INIT_CYCLE + 1: [0] * TAPS} for _ in range(PAIRS)]

        def coefs_at(p, cycle):
            best = max(c for c in history[p] if c <= cycle)
            return history[p][best]

        expect = {c: dict(check=0, dec_valid=0, level=0, out_valid=0, data=0, error=0, read=0,
                          ovf=0) for c in range(total + 8)}
        stimulus = {}
        updates = {}
        events = [(c, 1, None) for c in inits if c > INIT_CYCLE]
        signs = [[] for _ in range(PAIRS)]
        origin = 0
        ovf_cycles = set()

        def sign(p, j):
            return signs[p][j] if j >= origin else False

        def flush(until):
            """Apply updates and INITs landing at the end of cycles up to until"""
            nonlocal live, rho
            events.sort(key=lambda e: (e[0], e[1]))
            while events and events[0][0] <= until:
                c, kind, data = events.pop(0)
                if kind == 1:
                    live = [[0] * TAPS for _ in range(PAIRS)]
                    self.counts["inits"] += 1
                else:
                    p, regressors, negative, shift = data
                    live[p], saturated, rho[p] = update(live[p], regressors, negative, shift,
                                                        rho[p])
                    self.counts["updates"] += 1
                    self.counts["dithered"] += POINT < shift < STOP
                    if saturated:
                        ovf_cycles.add(c + 2)
                        self.counts["saturations"] += 1
                for q in range(PAIRS):
                    history[q][c + 1] = list(live[q])

        for n in range(self.symbols):
            b = self.beat(n)
            flush(b)
            if n == self.restart:
                origin = n
                rho = [dither_seed(p) for p in range(PAIRS)]
            if self.reset_window[0] <= b <= self.reset_window[1]:
                for p in range(PAIRS):
                    signs[p].append(False)
                continue

            y_all, tail_all, results = [], [], []
            pam2 = self.pam2_of(n)
            for p in range(PAIRS):
                tfb = 0
                if pam2:
                    for k in range(1, TAPS + 1):
                        if k == 1:
                            at = b + 1
                        elif k == 2:
                            at = b
                        elif k <= 4:
                            at = b - 1
                        else:
                            at = self.beat(n - k) + 3
                        value = coef(coefs_at(p, at)[k - 1])
                        tfb += nine_times(value) * (-1 if sign(p, n - k) else 1)
                tail = rng.randrange(-(1 << 20), 1 << 20)
                if pam2:
                    pick = rng.random()
                    target = rng.randrange(-2 * LEVEL, 2 * LEVEL) if pick < 0.5 else \
                        rng.randrange(-14 * LEVEL, 14 * LEVEL)
                else:
                    target = rng.randrange(-100 * LEVEL, 100 * LEVEL)
                y = target + tfb + tail
                limit = 1 << (FFE_OUT_W - 1)
                if not -limit <= y < limit:
                    y = rng.randrange(-limit, limit)
                z = y - tail - tfb
                if not -(1 << (Z_W - 1)) <= z < 1 << (Z_W - 1):
                    sys.exit(f"decision {n} pair {p}: z {z} outside {Z_W} bits")
                result = decide(z, pam2)
                if pam2:
                    tap1 = nine_times(coef(coefs_at(p, b + 1)[0]))
                    other = z + (-2 * tap1 if sign(p, n - 1) else 2 * tap1)
                    self.counts["tap1_flip"] += (other >= 0) != (z >= 0)
                y_all.append(y)
                tail_all.append(tail)
                results.append(result)
            held = n - origin < HELD_UNTIL
            for p in range(PAIRS):
                signs[p].append(not held and results[p][3] < 0)
            self.counts["pam2" if pam2 else "pam16"] += 1
            stimulus[b] = (y_all, tail_all)

            checked = not (pam2 and n < origin + WARMUP)
            low, high = self.reset_window
            d = expect[b + DEC_OFFSET]
            o = expect[b + OUT_OFFSET]
            if checked and not (b <= high and b + DEC_OFFSET >= low):
                d["dec_valid"] = 1
                d["check"] |= CHECK_LEVEL
                d["level"] = int(hexfield([0 if held else r[3] for r in results], UNFOLD_W), 16)
            if checked and not (b <= high and b + OUT_OFFSET >= low):
                o["out_valid"] = 1
                o["check"] |= CHECK_OUT
                o["data"] = int(hexfield([(r[0] << 16) | (r[1] & 0xFFFF) for r in results], 20), 16)
                o["error"] = int(hexfield([r[2] for r in results], 16), 16)

            # The update of decision n is enabled in its cycle and lands at its end
            c = b + UPDATE_OFFSET
            # The regressors assume the regular cadence, which the beats after
            # decision n keep only if they exist and are not cut by a reset
            if n < WARMUP or n + 4 >= self.symbols or \
                    any(self.in_reset(x) for x in range(b, max(c, self.beat(n + 3)) + 1)):
                continue
            burst = self.burst[0] <= n < self.burst[1]
            if rng.random() < 0.8 or burst:
                enable = [1 if burst else int(rng.random() < 0.8) for _ in range(PAIRS)]
                negative = [rng.randrange(2) for _ in range(PAIRS)]
                shift = 0 if burst else rng.choice(self.shifts)
                # INIT clears the filter after every update has landed, so
                # none lands with it
                if c in inits:
                    continue
                updates[c] = (enable, negative, shift)
                for p in range(PAIRS):
                    if not enable[p] or shift == STOP:
                        continue
                    if not equalize_at[c - 1]:
                        self.counts["gated"] += 1
                        continue
                    regressors = [sign(p, n - k) for k in range(1, TAPS + 1)]
                    events.append((c, 0, (p, regressors, negative[p], shift)))
        flush(total)
        return beats, stimulus, expect, updates, inits, pam2_at, equalize_at, ovf_cycles, history

    def write(self, path):
        rng = self.rng
        beats, stimulus, expect, updates, inits, pam2_at, equalize_at, ovf_cycles, history = \
            self.run()
        total = self.end_cycle

        def coefs_at(p, cycle):
            best = max(c for c in history[p] if c <= cycle)
            return history[p][best]

        reads = {}
        for c in range(RESET_CYCLES + 1, total - 10):
            if rng.random() < 0.25:
                bank = int(rng.random() < 0.1)
                address = OFS_TRAIN + rng.randrange(PAIRS * TAPS) if rng.random() < 0.9 else \
                    rng.randrange(1 << 12)
                reads[c] = (bank, address)
        lines = []
        for c in range(total):
            e = expect[c]
            if not self.in_reset(c):
                e["check"] |= CHECK_VALID | CHECK_OVF
                e["ovf"] = int(c in ovf_cycles)
            read = reads.get(c - RD_LAT)
            if read and not any(self.in_reset(x) for x in range(c - RD_LAT, c + 1)):
                bank, address = read
                offset = address - OFS_TRAIN
                value = 0
                if bank == 0 and 0 <= offset < PAIRS * TAPS:
                    value = coef(coefs_at(offset // TAPS, c - RD_LAT + 1)[offset % TAPS])
                e["check"] |= CHECK_READ
                e["read"] = value & ((1 << COEF_W) - 1)
            # The FEXT tail of a decision comes one cycle after its y
            valid = int(c in beats)
            if valid:
                y = stimulus[c][0]
            else:
                y = [rng.randrange(1 << FFE_OUT_W) for _ in range(PAIRS)]
            if c - 1 in beats:
                tail = stimulus[c - 1][1]
            else:
                tail = [rng.randrange(1 << TAIL_W) for _ in range(PAIRS)]
            update = updates.get(c)
            if update:
                enable, negative, shift = update
            else:
                enable, negative, shift = [0] * PAIRS, [rng.randrange(2) for _ in range(PAIRS)], \
                    rng.randrange(32)
            read = reads.get(c)
            fields = [
                int(self.in_reset(c)), self.rate, pam2_at[c], equalize_at[c], valid,
                hexfield(y, FFE_OUT_W), hexfield(tail, TAIL_W),
                int(hexfield(enable, 1), 16), int(hexfield(negative, 1), 16), shift,
                int(c in inits), int(read is not None), read[0] if read else rng.randrange(2),
                read[1] if read else rng.randrange(1 << 12),
            ]
            text = " ".join(f if isinstance(f, str) else f"{f:x}" for f in fields)
            lines.append(f"C {text} {e['check']:x} {e['dec_valid']:x} {e['level']:x} "
                         f"{e['out_valid']:x} {e['data']:x} {e['error']:x} {e['read']:x} "
                         f"{e['ovf']:x}")
        with open(path, "w") as out:
            out.write(f"# generated by dv/unit/thp/train_fb_case.py, {self.symbols} symbols\n")
            for line in lines:
                out.write(line + "\n")
            out.write("E\n")
        c = self.counts
        if c["updates"] < 500 or c["gated"] < 20 or c["saturations"] < 1 or c["inits"] < 1 or \
                c["tap1_flip"] < 50 or c["dithered"] < 300:
            sys.exit(f"the case misses a feature: {c}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols", type=int, default=2400)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    case = Case(args.case, args.seed, args.symbols)
    case.write(args.out)
    print(f"{args.case}: {case.symbols} symbols, {case.end_cycle} cycles, {case.counts} -> {args.out}")


if __name__ == "__main__":
    sys.exit(main())
