#!/usr/bin/env python3
"""Writes one precoder test case for sec_txhist in the THP build: per-cycle
stimulus and the expected line-driver words, chain inputs, regressor reads
and coefficient reads."""

import argparse
import random
import sys

from thp_ref import AGGRESSORS, COEF_W, PAIRS, THP_TAPS, THP_W, level_of, precode, sec, wrap

OFS_THP = sec("OFS_THP")
ALIGN_OFFSET = sec("ALIGN_OFFSET")
ALIGN_W = sec("ALIGN_W")
GROUPS = sec("UPDATE_GROUPS")
TXDAC_LAT = sec("TXDAC_LAT")
RD_LAT = sec("COEF_RD_LAT")
LEAD = sec("CANCEL_IN_LEAD")
SWAP_RX, SWAP_TX, SWAP_BOTH = 1, 2, 3
RESET_CYCLES = 4
TRAFFIC_SCALE = 3

CHECK_DAC_VALID, CHECK_DAC, CHECK_TXH_VALID, CHECK_TXH, CHECK_RGR, CHECK_READ = 1, 2, 4, 8, 16, 32

CASES = {
    # name: rate, scale, cadence, a shadow write right before each swap mark
    "random_400": (0, "moderate", "regular", False),
    "random_200": (1, "moderate", "regular", False),
    "peak_400": (0, "peak", "regular", False),
    "peak_200": (1, "peak", "regular", False),
    "gap_400": (0, "moderate", "gaps", False),
    "double_200": (1, "moderate", "doubles", False),
    "swap_write_400": (0, "moderate", "regular", True),
    "swap_write_200": (1, "moderate", "regular", True),
}

# Cadence breaks, per block of cycles: gaps of one to three cycles at 400 MBd,
# a beat in the cycle between two beats at 200 MBd
BREAK_BLOCK = 8
BREAK_CHANCE = 0.5


def hexfield(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (i * width)
    return f"{word:x}"


class Case:

    def __init__(self, name, echo_taps, next_taps, seed, align_bits=ALIGN_W, lag_bits=6):
        self.rate, self.scale, self.cadence, self.swap_writes = CASES[name]
        self.step = 2 if self.rate else 1
        self.seed = seed
        self.breaks = {}
        self.echo_group = echo_taps // GROUPS
        self.next_group = next_taps // GROUPS
        self.rng = random.Random(seed)
        align_max = (1 << align_bits) - 1
        self.lag_max = (1 << lag_bits) - 1
        self.align = [
            self.rng.choice([0, align_max, self.rng.randrange(align_max + 1)]) for _ in range(PAIRS)
        ]
        self.resets = set(range(RESET_CYCLES))
        self.marks = {}
        self.inits = set()
        self.writes = {}
        self.reads = {}
        self.quiet_cycles = set()
        self.wraps = 0
        self.known_words = 0
        self.broken_words = 0

    # Random values
    def tap(self):
        if self.scale == "peak":
            return self.rng.choice([-(1 << (COEF_W - 1)), (1 << (COEF_W - 1)) - 1])
        return self.rng.randrange(-(1 << 13), 1 << 13)

    def bank(self):
        if self.scale == "peak" and self.rng.random() < 0.5:
            return [[-(1 << (COEF_W - 1))] * THP_TAPS for _ in range(PAIRS)]
        return [[self.tap() for _ in range(THP_TAPS)] for _ in range(PAIRS)]

    def index(self):
        if self.scale == "peak":
            return self.rng.choice([0, 15])
        return self.rng.randrange(16)

    # Plan
    def beat_cycle(self, cycle):
        regular = (cycle - RESET_CYCLES) % self.step == 0
        if self.cadence == "regular":
            return regular
        block, offset = divmod(cycle, BREAK_BLOCK)
        if block not in self.breaks:
            rng = random.Random(self.seed * 100003 + block)
            if rng.random() < BREAK_CHANCE:
                start = rng.randrange(BREAK_BLOCK - 3)
                self.breaks[block] = range(start, start + rng.randint(1, 3))
            else:
                self.breaks[block] = range(0)
        breaks = self.breaks[block]
        if self.cadence == "gaps":
            return regular and offset not in breaks
        return regular or offset in breaks[:1]

    def next_beat(self, cycle):
        while not self.beat_cycle(cycle):
            cycle += 1
        return cycle

    def load(self, cycle, bank):
        """Shadow writes, one a cycle, some words rewritten with part of the lanes."""
        for p in range(PAIRS):
            for k in range(THP_TAPS):
                address = OFS_THP + THP_TAPS * p + k
                self.writes[cycle] = (address, bank[p][k] & ((1 << COEF_W) - 1), 0b111)
                cycle += 1
                if self.rng.random() < 0.1:
                    mask = self.rng.choice([0b001, 0b010, 0b100, 0b011, 0b110, 0b000])
                    self.writes[cycle] = (address, self.rng.randrange(1 << COEF_W), mask)
                    cycle += 1
        for address in (OFS_THP - 1, OFS_THP + PAIRS * THP_TAPS, sec("OFS_DFE"), 0x000):
            self.writes[cycle] = (address, self.rng.randrange(1 << COEF_W), 0b111)
            cycle += 1
        return cycle

    def swap(self, cycle, swap_class):
        """Mark in T0(S) + 1 for the first beat S at or after cycle.

        The latest shadow write that the swap may take is presented in the
        cycle before the mark, which is where the swap_write cases put one."""
        beat = self.next_beat(cycle)
        self.marks[beat + 1] = swap_class
        if self.swap_writes:
            address = OFS_THP + self.rng.randrange(PAIRS * THP_TAPS)
            mask = self.rng.choice([0b111, 0b111, 0b111, 0b011, 0b100])
            self.writes[beat] = (address, self.rng.randrange(1 << COEF_W), mask)
        return beat + 1

    def quiet_run(self, cycle, length):
        self.quiet_cycles.update(range(cycle, cycle + length))
        return cycle + length

    def plan(self):
        rng = self.rng
        step = self.step * TRAFFIC_SCALE

        # Random storage, reset, then beats from the first cycle after it
        cycle = RESET_CYCLES + 40 * step
        self.inits.add(cycle + rng.randrange(2))
        cycle = self.load(cycle + 20, self.bank())
        cycle = self.swap(cycle + 4, SWAP_TX) + 60 * step
        cycle = self.quiet_run(cycle, 12 * step) + 30 * step
        cycle = self.load(cycle, self.bank())
        cycle = self.swap(cycle + 4, SWAP_BOTH) + 50 * step
        cycle = self.swap(cycle, SWAP_RX) + 50 * step

        # Initialization with nonzero taps, in the two cycles of a beat
        self.inits.add(self.next_beat(cycle) + rng.randrange(2))
        cycle += 40 * step
        cycle = self.load(cycle, self.bank())
        cycle = self.swap(cycle + 4, SWAP_TX) + 80 * step

        # Reset in mid-traffic, storage kept, a beat in the first cycle after
        start = self.next_beat(cycle)
        self.resets.update(range(start, start + (2 if self.rate else 3)))
        if self.inits & set(self.marks):
            sys.exit("an initialization meets a swap")
        if set(self.writes) & set(self.marks):
            sys.exit("a shadow write meets a swap mark")
        cycle = start + 200 * step
        cycle = self.swap(cycle, SWAP_BOTH) + 60 * step
        self.traffic_end = cycle

        # Reads throughout, clear of every exchange, and every word at the end
        near_mark = {m + d for m in self.marks for d in range(-RD_LAT - 1, 2)}
        for c in range(RESET_CYCLES, cycle):
            if c in near_mark or c in self.writes or rng.random() > 0.2:
                continue
            if rng.random() < 0.1:
                address = rng.choice([OFS_THP - 1, OFS_THP + PAIRS * THP_TAPS, 0xFFF,
                                      rng.randrange(1 << 12)])
            else:
                address = OFS_THP + rng.randrange(PAIRS * THP_TAPS)
            self.reads[c] = (rng.randrange(2), address)
        for bank in (0, 1):
            for address in range(OFS_THP - 1, OFS_THP + PAIRS * THP_TAPS + 1):
                self.reads[cycle] = (bank, address)
                cycle += 1
        self.end_cycle = cycle + 8

    # Evaluation
    def run(self):
        rng = self.rng
        total = self.end_cycle
        live = [[None] * THP_TAPS for _ in range(PAIRS)]
        shadow = [[None] * THP_TAPS for _ in range(PAIRS)]
        expect = {c: {"check": 0} for c in range(total + 8)}
        stimulus = []

        # Per segment between resets: beat cycles and precoded values
        segments = []
        beats = None
        beat_at = {}
        tails = {}
        levels = {}

        for c in range(total):
            in_reset = c in self.resets
            if in_reset:
                beats = None
            valid = int(self.beat_cycle(c) and c < self.traffic_end)
            quiet = int(c in self.quiet_cycles)
            index = [self.index() for _ in range(PAIRS)]
            beat = valid and not in_reset
            if beat:
                if beats is None:
                    beats = {"cycles": [], "values": [], "lost": set()}
                    segments.append(beats)
                m = len(beats["cycles"])
                beats["cycles"].append(c)
                beats["values"].append(None)
                beat_at[c] = (beats, m)
                levels[c] = [0 if quiet else level_of(i) for i in index]

            # A beat in flight is lost if reset comes before it leaves
            if in_reset:
                for t0 in range(c - TXDAC_LAT, c):
                    if t0 in beat_at:
                        segment, m = beat_at[t0]
                        segment["lost"].add(m)

            # Tail of v(m) in T0(m) + 1, the shadow bank if the mark is here
            swap_class = self.marks.get(c, 0)
            exchange = swap_class in (SWAP_TX, SWAP_BOTH)
            if c - 1 in beat_at:
                source = shadow if exchange else live
                tails[c - 1] = [list(row[1:]) for row in source]
            if c - 2 in beat_at:
                segment, m = beat_at[c - 2]
                if m not in segment["lost"]:
                    segment["values"][m] = self.precode_beat(segment, m, levels[c - 2],
                                                             live, tails[c - 2])

            # End of cycle: initialization, exchange, the write presented in it
            if c in self.inits and not exchange:
                live = [[0] * THP_TAPS for _ in range(PAIRS)]
            if exchange:
                live, shadow = shadow, live
            if c in self.writes:
                address, data, mask = self.writes[c]
                offset = address - OFS_THP
                if 0 <= offset < PAIRS * THP_TAPS:
                    pair, tap = divmod(offset, THP_TAPS)
                    old = shadow[pair][tap]
                    if old is None and mask != 0b111:
                        shadow[pair][tap] = None
                    else:
                        raw = (old or 0) & ((1 << COEF_W) - 1)
                        for lane, (low, high) in enumerate(((0, 8), (8, 16), (16, COEF_W))):
                            if mask >> lane & 1:
                                bits = ((1 << (high - low)) - 1) << low
                                raw = (raw & ~bits) | (data & bits)
                        shadow[pair][tap] = wrap(raw, COEF_W)
            if c in self.reads:
                bank, address = self.reads[c]
                offset = address - OFS_THP
                value = 0
                if 0 <= offset < PAIRS * THP_TAPS:
                    pair, tap = divmod(offset, THP_TAPS)
                    value = (shadow if bank else live)[pair][tap]
                if value is not None and not any(d in self.resets for d in range(c, c + RD_LAT + 1)):
                    e = expect[c + RD_LAT]
                    e["check"] |= CHECK_READ
                    e["read"] = value & ((1 << COEF_W) - 1)

            write = self.writes.get(c)
            read = self.reads.get(c)
            stimulus.append([
                int(in_reset), valid, hexfield(index, 4), quiet, int(swap_class != 0), swap_class,
                int(c in self.inits), int(write is not None),
                write[0] if write else rng.randrange(1 << 12),
                write[1] if write else rng.randrange(1 << COEF_W),
                write[2] if write else rng.randrange(8), int(read is not None),
                read[0] if read else rng.randrange(2), read[1] if read else rng.randrange(1 << 12),
                rng.randrange(GROUPS),
                rng.choice([0, self.lag_max, rng.randrange(self.lag_max + 1)]),
            ])

        self.expect_outputs(segments, stimulus, expect)
        return stimulus, expect

    def precode_beat(self, segment, m, level, live, tail):
        """v(m) of every pair, None where a tap that matters is unknown"""
        values = []
        for p in range(PAIRS):
            if level[p] == 0:
                values.append(0)
                continue
            past = []
            for k in range(1, THP_TAPS + 1):
                if m - k < 0:
                    past.append(0)
                else:
                    earlier = segment["values"][m - k]
                    past.append(None if earlier is None else earlier[p])
            taps = [live[p][0]] + tail[p]
            v = precode(level[p], taps, past)
            values.append(v)
            if v is not None:
                exact = (level[p] << 19) - sum(t * x for t, x in zip(taps, past) if t and x)
                if not -512 <= exact >> 14 < 512:
                    self.wraps += 1
        return values

    def expect_outputs(self, segments, stimulus, expect):
        step = self.step
        resets = self.resets

        def clear(low, high):
            return not any(c in resets for c in range(low, high + 1))

        # Line-driver words and their valid, TXDAC_LAT cycles after the beat
        dac_beats = {}
        for segment in segments:
            for m, t0 in enumerate(segment["cycles"]):
                if m not in segment["lost"]:
                    dac_beats[t0 + TXDAC_LAT] = segment["values"][m]
        for c in range(RESET_CYCLES, self.end_cycle):
            if c in resets:
                continue
            e = expect[c]
            e["check"] |= CHECK_DAC_VALID
            e["dac_valid"] = int(c in dac_beats)
            values = dac_beats.get(c)
            if values is not None and all(v is not None for v in values):
                e["check"] |= CHECK_DAC
                e["dac"] = hexfield(values, THP_W)
                self.known_words += 1
                if any(values) and (c - 1 in dac_beats) != (step == 1):
                    self.broken_words += 1

        # Chain inputs and regressor reads keep no defined alignment across a
        # cadence break, so the irregular cases check the words alone
        if self.cadence != "regular":
            return

        # Chain inputs and regressor reads, within each segment
        for number, segment in enumerate(segments):
            first = segment["cycles"][0]
            last_beat = segment["cycles"][-1]
            end = self.end_cycle if number == len(segments) - 1 else min(
                c for c in resets if c > first)

            def symbol(q, index):
                if index < 0:
                    return 0
                if index >= len(segment["values"]):
                    return None
                values = segment["values"][index]
                return None if values is None else values[q]

            # txh in T0(j) - 2 carries v(j - 8 - A), loaded in T0(j) - 3
            for c in range(first + 4, min(end, last_beat + 1)):
                if not clear(c - 4, c + 2):
                    continue
                e = expect[c]
                j, late = divmod(c + LEAD - first, step)
                e["check"] |= CHECK_TXH_VALID
                e["txh_valid"] = int(late == 0)
                if late:
                    continue
                echo = [symbol(p, j - ALIGN_OFFSET - self.align[p]) for p in range(PAIRS)]
                nxt = [symbol(q, j - ALIGN_OFFSET - self.align[p])
                       for p in range(PAIRS) for q in AGGRESSORS[p]]
                if None not in echo + nxt:
                    e["check"] |= CHECK_TXH
                    e["echo"] = hexfield(echo, THP_W)
                    e["next"] = hexfield(nxt, THP_W)

            # A read in cycle c returns in c + 1, J being the index on txh in c
            for c in range(first + 6, min(end - 1, last_beat)):
                if not clear(c - 6, c + 1):
                    continue
                group, lag = stimulus[c][14], stimulus[c][15]
                current = (c + LEAD - first) // step
                base = current - lag - group - ALIGN_OFFSET
                echo, nxt = [], []
                for p in range(PAIRS):
                    for i in range(self.echo_group):
                        echo.append(symbol(p, base - GROUPS * i - self.align[p]))
                for p in range(PAIRS):
                    for q in AGGRESSORS[p]:
                        for i in range(self.next_group):
                            nxt.append(symbol(q, base - GROUPS * i - self.align[p]))
                if None not in echo + nxt:
                    e = expect[c + 1]
                    e["check"] |= CHECK_RGR
                    e["rgr_echo"] = hexfield(echo, THP_W)
                    e["rgr_next"] = hexfield(nxt, THP_W)

    def write(self, path):
        stimulus, expect = self.run()
        if self.scale == "peak" and self.wraps < 1000:
            sys.exit(f"only {self.wraps} wraps in a peak case")
        if self.cadence != "regular" and self.broken_words < 100:
            sys.exit(f"only {self.broken_words} precoded words right after a cadence break")
        keys = ("check", "dac_valid", "dac", "txh_valid", "echo", "next", "rgr_echo", "rgr_next",
                "read")
        with open(path, "w") as out:
            out.write("# generated by dv/unit/thp/precoder_case.py\n")
            out.write(f"P {self.rate} {hexfield(self.align, ALIGN_W)}\n")
            for c, fields in enumerate(stimulus):
                e = expect[c]
                text = " ".join(f if isinstance(f, str) else f"{f:x}" for f in fields)
                values = (e.get(key, 0) for key in keys)
                text += " " + " ".join(v if isinstance(v, str) else f"{v:x}" for v in values)
                out.write(f"C {text}\n")
            out.write("E\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--echo-taps", type=int, default=sec("ECHO_TAPS"))
    parser.add_argument("--next-taps", type=int, default=sec("NEXT_TAPS"))
    parser.add_argument("--align-bits", type=int, default=ALIGN_W,
                        help="alignment bits the history keeps; the rest stay zero")
    parser.add_argument("--lag-bits", type=int, default=6,
                        help="regressor lag bits the history serves; the rest stay zero")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    case = Case(args.case, args.echo_taps, args.next_taps, args.seed, args.align_bits,
                args.lag_bits)
    case.plan()
    case.write(args.out)
    print(f"{args.case}: {case.end_cycle} cycles, {case.known_words} known words, "
          f"{case.wraps} wraps, {case.broken_words} after a break, {len(case.marks)} swaps, {len(case.inits)} initializations, "
          f"{len(case.reads)} reads -> {args.out}")


if __name__ == "__main__":
    sys.exit(main())
