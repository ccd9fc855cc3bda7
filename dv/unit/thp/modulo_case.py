#!/usr/bin/env python3
"""Writes one modulo slicer test case for sec_slicer in the THP build, in the
case format of the slicer testbench: per-cycle stimulus and expected outputs.

Lags 2 and 3 come from the level tables on u, and the FEXT tail and the lag 4
products on the rebuilt operand are presented one cycle after y."""

import argparse
import random
import sys

from thp_ref import AGGRESSORS, COEF_W, COUNT_MAX, PAIRS, PERIOD, decide, sec

FFE_OUT_W = sec("FFE_OUT_W")
TAIL_W = sec("THP_SLICE_W")
Z_W = sec("THP_Z_W")
UNFOLD_W = sec("UNFOLD_W")
PROD_W = sec("FB_PROD_W")
PATHS = sec("PATHS")
LAGS = sec("FEXT_TABLE_LAGS")
FIRST_LAG = sec("FEXT_FIRST_LAG")
REBUILT_LAG = sec("FEXT_REBUILT_LAG")
LAG4_W = sec("THP_FEXT_PROD_W")
FFE_OUT_LAT = sec("FFE_OUT_LAT")
DEC_LAT = sec("DEC_LAT")
LAT = sec("LAT_CYCLES")
RD_LAT = sec("COEF_RD_LAT")
OFS_DFE = sec("OFS_DFE")
FRAC = sec("SLICE_FRAC")
RESET_CYCLES = 4
FIRST_BEAT = 6
DEC_OFFSET = DEC_LAT - FFE_OUT_LAT
OUT_OFFSET = LAT - FFE_OUT_LAT
MID_RESET_CYCLES = 3

# The soft value and error raise no overflow for the first SEC_FLUSH
# decisions after a reset, nor for the PRE beats ahead of them (the slicer
# testbench runs at the full echo span)
OVF_HOLD = sec("ECHO_TAPS") + sec("FLUSH_EXTRA") + sec("FFE_PRE")

# Decisions this far short of the flush keep u = 0 in the decision register
# and the history, through the training feedback span or the FEXT span
HELD_UNTIL = OVF_HOLD - max(sec("THP_TAPS"), sec("FEXT_TAPS") + 1)

# PAM2 decisions subtract the training feedback filter, whose tail chain is
# not reset. The first cycle after reset clears the filter, and the decisions
# before the chain has flushed run without FEXT and are not checked.
WARMUP = 40
LEVEL = 1 << FRAC

CHECK_VALID, CHECK_LEVEL, CHECK_OUT, CHECK_READ, CHECK_OVF = 1, 2, 4, 8, 16

# Largest FEXT tail and slicer value the sizes allow, in Q16.14
TAIL_BOUND = 13 * 3 * (1 << (COEF_W - 1)) * (15 + 32 * COUNT_MAX)
LAG4_BOUND = (1 << (COEF_W - 1)) * (15 + 32 * COUNT_MAX)
Z_BOUND = (1 << (Z_W - 1)) - 1

CASES = {
    # name: rate, pam2
    "modulo_400": (0, 0),
    "modulo_200": (1, 0),
    "modulo_pam2_400": (0, 1),
    "modulo_pam2_200": (1, 1),
}


def hexfield(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (i * width)
    return f"{word:x}"


def boundaries():
    """Fold boundaries (odd multiples of 16 levels, saturation included)
    and PAM16 thresholds in every fold, in slicer units"""
    folds = [16 * j * LEVEL for j in range(-7, 8, 2)]
    thresholds = [(2 * t + 32 * k) * LEVEL for k in range(-3, 4) for t in range(-7, 8)]
    return folds + thresholds


class Case:

    def __init__(self, name, seed, symbols):
        self.rate, self.pam2 = CASES[name]
        self.step = 2 if self.rate else 1
        self.rng = random.Random(seed)
        self.symbols = symbols
        self.edges = boundaries()
        self.unfolded = [[] for _ in range(PAIRS)]
        self.origin = 0
        self.counts = {"fold": 0, "saturated": 0, "boundary": 0}
        self.unchecked = set()

    def beat(self, n):
        return FIRST_BEAT + self.step * n

    def fext_set(self, scale):
        limit = 1 << (COEF_W - 1)
        if scale == "zero":
            return [[[0] * LAGS for _ in range(3)] for _ in range(PAIRS)]
        if scale == "full":
            return [[[self.rng.randrange(-limit, limit) for _ in range(LAGS)] for _ in range(3)]
                    for _ in range(PAIRS)]
        return [[[self.rng.randrange(-(1 << 11), 1 << 11) for _ in range(LAGS)] for _ in range(3)]
                for _ in range(PAIRS)]

    def table_word(self, fext, lags):
        word = 0
        for p in range(PAIRS):
            for s in range(3):
                for lag in lags:
                    for m in range(8):
                        value = fext[p][s][lag] * (2 * m + 1)
                        at = (((3 * p + s) * LAGS + lag) * 8 + m) * PROD_W
                        word |= (value & ((1 << PROD_W) - 1)) << at
        return word

    def past(self, q, n):
        return self.unfolded[q][n] if n >= self.origin else 0

    def short_lags(self, p, n, fext):
        return sum(fext[p][s][lag - FIRST_LAG] * self.past(q, n - lag)
                   for s, q in enumerate(AGGRESSORS[p])
                   for lag in range(FIRST_LAG, REBUILT_LAG))

    def lag4_products(self):
        """Products of the lag 4 registers, random within their bound"""
        rng = self.rng
        if rng.random() < 0.1:
            return [[rng.choice([-LAG4_BOUND, LAG4_BOUND, 0]) for _ in range(3)] for _ in range(PAIRS)]
        return [[rng.randrange(-LAG4_BOUND, LAG4_BOUND + 1) for _ in range(3)] for _ in range(PAIRS)]

    def target(self):
        """A slicer value z to aim at"""
        rng = self.rng
        pick = rng.random()
        if pick < 0.45:
            self.counts["boundary"] += 1
            return rng.choice(self.edges) + rng.choice([-1, 0, 0, 1, -32, 31, 32, -33])
        if pick < 0.75:
            return rng.randrange(-100 * LEVEL, 100 * LEVEL)
        if pick < 0.85:
            return rng.choice([-1, 1]) * rng.randrange(Z_BOUND // 2, Z_BOUND)
        return None

    def inputs(self, p, n, fext, lag4):
        """y and the tail that make z hit a target, within the port sizes"""
        rng = self.rng
        terms = self.short_lags(p, n, fext) + sum(lag4)
        z = self.target()
        if z is None:
            return rng.randrange(-(1 << (FFE_OUT_W - 1)), 1 << (FFE_OUT_W - 1)), \
                rng.randrange(-TAIL_BOUND, TAIL_BOUND + 1)
        y = rng.randrange(-(1 << (FFE_OUT_W - 2)), 1 << (FFE_OUT_W - 2))
        tail = y - z - terms
        if not -(1 << (TAIL_W - 1)) <= tail < 1 << (TAIL_W - 1):
            tail = rng.randrange(-TAIL_BOUND, TAIL_BOUND + 1)
        return y, tail

    def build(self):
        rng = self.rng
        total_symbols = self.symbols
        self.fext_epochs = [(0, self.fext_set("moderate")), (total_symbols // 3, self.fext_set("full")),
                            (2 * total_symbols // 3, self.fext_set("moderate"))]
        if self.pam2:
            self.fext_epochs = [(0, self.fext_set("zero")), (WARMUP, self.fext_set("moderate"))] + \
                self.fext_epochs[1:]
        first = total_symbols // 2
        self.reset_window = (self.beat(first), self.beat(first) + MID_RESET_CYCLES - 1)
        restart = first
        while self.beat(restart) <= self.reset_window[1]:
            restart += 1
        self.restart = restart
        self.end_cycle = self.beat(total_symbols) + 40
        self.reads = {}
        self.writes = {}
        for c in range(RESET_CYCLES, self.end_cycle - 10):
            if rng.random() < 0.1:
                self.writes[c] = (rng.choice([OFS_DFE + rng.randrange(96), rng.randrange(1 << 12)]),
                                  rng.randrange(1 << COEF_W), rng.randrange(8))
            elif rng.random() < 0.2:
                self.reads[c] = (rng.randrange(2), rng.choice([OFS_DFE + rng.randrange(96),
                                                               rng.randrange(1 << 12)]))

    def fext_for(self, n):
        current = self.fext_epochs[0][1]
        for start, fext in self.fext_epochs:
            if start <= n:
                current = fext
        return current

    def run(self):
        rng = self.rng
        low, high = self.reset_window
        in_reset = lambda c: c < RESET_CYCLES or low <= c <= high  # noqa: E731
        total = self.end_cycle
        beats = {self.beat(n): n for n in range(self.symbols) if not in_reset(self.beat(n))}
        expect = {c: dict(check=0, dec_valid=0, level=0, out_valid=0, data=0, error=0, read=0, ovf=0)
                  for c in range(total + LAT)}

        # Lag 3 switches in the S1 cycle of decision M and lag 2 one cycle later. The
        # lag 4 entries switch with lag 3 and must not reach z.
        tables = {0: self.table_word(self.fext_epochs[0][1], range(LAGS))}
        for (start, fext), (_, old) in zip(self.fext_epochs[1:], self.fext_epochs):
            tables[self.beat(start)] = self.table_word(fext, (1, 2)) | self.table_word(old, (0,))
            tables[self.beat(start) + 1] = self.table_word(fext, range(LAGS))

        low, high = self.reset_window
        stimulus = {}
        late = {}
        lines = []
        for n in range(self.symbols):
            if n == self.restart:
                self.origin = n
            fext = self.fext_for(n)
            since_reset = n - self.restart if n >= self.restart else n
            held = since_reset < HELD_UNTIL
            y, tail, results = [], [], []
            lag4 = self.lag4_products()
            for p in range(PAIRS):
                y_p, tail_p = self.inputs(p, n, fext, lag4[p])
                y.append(y_p)
                tail.append(tail_p)
                z = y_p - tail_p - self.short_lags(p, n, fext) - sum(lag4[p])
                if not -(1 << (Z_W - 1)) <= z < 1 << (Z_W - 1):
                    sys.exit(f"decision {n} pair {p}: z {z} outside {Z_W} bits")
                index, soft, error, u, clipped = decide(z, self.pam2)
                k = (u - (2 * index - 15)) // 32
                self.counts["fold"] += k != 0
                self.counts["saturated"] += abs((z + PERIOD // 2) // PERIOD) > COUNT_MAX
                results.append((index, soft, error, u, clipped))
            for p in range(PAIRS):
                self.unfolded[p].append(0 if held else results[p][3])
            stimulus[self.beat(n)] = y
            late[self.beat(n) + 1] = (tail, [value for pair in lag4 for value in pair])

            # A reset kills every beat still in the pipeline
            d = expect[self.beat(n) + DEC_OFFSET]
            o = expect[self.beat(n) + OUT_OFFSET]
            warm = self.pam2 and n < WARMUP
            if warm:
                self.unchecked.add(self.beat(n) + OUT_OFFSET)
            if not (self.beat(n) <= high and self.beat(n) + DEC_OFFSET >= low):
                d["dec_valid"] = 1
                d["check"] |= 0 if warm else CHECK_LEVEL
                d["level"] = int(hexfield([0 if held else r[3] for r in results], UNFOLD_W), 16)
            if not (self.beat(n) <= high and self.beat(n) + OUT_OFFSET >= low):
                o["out_valid"] = 1
                o["check"] |= 0 if warm else CHECK_OUT
                o["data"] = int(hexfield([(r[0] << 16) | (r[1] & 0xFFFF) for r in results], 20), 16)
                o["error"] = int(hexfield([r[2] for r in results], 16), 16)
                if since_reset >= OVF_HOLD:
                    o["ovf"] = int(any(r[4] for r in results))

        for c in range(total):
            e = expect[c]
            if not in_reset(c):
                e["check"] |= CHECK_VALID | (0 if c in self.unchecked else CHECK_OVF)
            if c - RD_LAT in self.reads and not any(in_reset(d) for d in range(c - RD_LAT, c + 1)):
                e["check"] |= CHECK_READ

            if c in tables:
                lines.append(f"F {tables[c]:0{PATHS * LAGS * 8 * PROD_W // 4}x}")
            valid = int(c in beats)
            if valid:
                y = stimulus[c]
            else:
                y = [rng.randrange(1 << FFE_OUT_W) for _ in range(PAIRS)]
            if c - 1 in beats:
                tail, lag4 = late[c]
            else:
                tail = [rng.randrange(1 << TAIL_W) for _ in range(PAIRS)]
                lag4 = [rng.randrange(1 << LAG4_W) for _ in range(PATHS)]
            lines.append(f"L {hexfield(lag4, LAG4_W)}")
            write = self.writes.get(c)
            read = self.reads.get(c)
            mark = int(rng.random() < 0.01)
            fields = [
                int(in_reset(c)), self.rate, self.pam2, valid, hexfield(y, FFE_OUT_W),
                hexfield(tail, TAIL_W), mark, rng.randrange(1, 4),
                int(write is not None), write[0] if write else rng.randrange(1 << 12),
                write[1] if write else rng.randrange(1 << COEF_W),
                write[2] if write else rng.randrange(8), int(read is not None),
                read[0] if read else rng.randrange(2), read[1] if read else rng.randrange(1 << 12),
                rng.randrange(16), rng.randrange(16), rng.randrange(32),
                int(c == RESET_CYCLES or rng.random() < 0.01),
            ]
            lines.append(("C", c, fields))
        return lines, expect

    def write(self, path):
        lines, expect = self.run()
        if self.pam2 and self.counts["fold"] != 0:
            sys.exit(f"a PAM2 decision folded: {self.counts}")
        if not self.pam2 and (self.counts["fold"] < 200 or self.counts["saturated"] < 100):
            sys.exit(f"too few folds or saturated counts: {self.counts}")
        with open(path, "w") as out:
            out.write(f"# generated by dv/unit/thp/modulo_case.py, {self.symbols} symbols\n")
            for line in lines:
                if isinstance(line, str):
                    out.write(line + "\n")
                    continue
                _, cycle, fields = line
                e = expect[cycle]
                text = " ".join(f if isinstance(f, str) else f"{f:x}" for f in fields)
                out.write(f"C {text} {e['check']:x} {e['dec_valid']:x} {e['level']:x} "
                          f"{e['out_valid']:x} {e['data']:x} {e['error']:x} {e['read']:x} "
                          f"{e['ovf']:x}\n")
            out.write("E\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--symbols", type=int, default=3000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    case = Case(args.case, args.seed, args.symbols)
    case.build()
    case.write(args.out)
    print(f"{args.case}: {case.symbols} symbols, {case.end_cycle} cycles, {case.counts} -> {args.out}")


if __name__ == "__main__":
    sys.exit(main())
