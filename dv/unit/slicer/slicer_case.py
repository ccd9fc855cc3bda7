#!/usr/bin/env python3
"""Writes one slicer test case: per-cycle stimulus and expected outputs."""

import argparse
import random
import sys
from pathlib import Path

from slicer_ref import (AGGRESSORS, COEF_W, FEXT_TABLE_LAGS, PAIRS, PROD_W, TABLE_TAPS, SlicerRef,
                        odd_multiples, sec, upper, wrap)

FFE_PRE = sec("FFE_PRE")
FFE_OUT_LAT = sec("FFE_OUT_LAT")
DEC_LAT = sec("DEC_LAT")
LAT = sec("LAT_CYCLES")
RD_LAT = sec("COEF_RD_LAT")
OFS_DFE = sec("OFS_DFE")
STRIDE = sec("DFE_TAPS")
FFE_OUT_W = sec("FFE_OUT_W")
SLICE_W = sec("SLICE_W")
LEVEL_W = sec("LEVEL_W")
PATHS = sec("PATHS")
SWAP_RX = 1
SWAP_TX = 2
SWAP_BOTH = 3
RESET_CYCLES = 4
FIRST_BEAT = 6

# Relative to the FFE beat of decision n, T0(n + FFE_PRE) + FFE_OUT_LAT
S1_OFFSET = 0
DEC_OFFSET = DEC_LAT - FFE_OUT_LAT
OUT_OFFSET = LAT - FFE_OUT_LAT
UPDATE_OFFSET = OUT_OFFSET + 1

CHECK_VALID, CHECK_LEVEL, CHECK_OUT, CHECK_READ, CHECK_OVF = 1, 2, 4, 8, 16

CASES = {
    # name: rate, pam2, scale, special event
    "pam16_400": (0, 0, "moderate", None),
    "pam16_200": (1, 0, "moderate", None),
    "pam2_400": (0, 1, "moderate", None),
    "pam2_200": (1, 1, "moderate", None),
    "full_400": (0, 0, "full", None),
    "full_200": (1, 0, "full", None),
    "reset_400": (0, 0, "moderate", "reset"),
    "reset_200": (1, 0, "moderate", "reset"),
    "restart_400": (0, 0, "moderate", "restart"),
    "restart_200": (1, 0, "moderate", "restart"),
    "race_400": (0, 0, "moderate", "race"),
    "init_400": (0, 0, "moderate", "init"),
    "init_200": (1, 0, "moderate", "init"),
    "rate_400_200": (0, 0, "moderate", "rate"),
    "rate_200_400": (1, 0, "moderate", "rate"),
}
MID_RESET_CYCLES = 3
# beats that keep the old cadence after a rate change, as a line that follows late
RATE_LAG_BEATS = 5
RACE_WORDS = 32

TAIL_BOUND = 13 * 3 * (1 << (COEF_W - 1)) * 15
SWAP_LEAD = sec("SWAP_LEAD")
FLUSH_EXTRA = sec("FLUSH_EXTRA")
# the testbench leaves FEXT_TAPS at its default
FEXT_REACH = sec("FEXT_TAPS") + 1


def hexfield(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (i * width)
    return f"{word:0{(width * len(values) + 3) // 4}x}"


class Case:

    def __init__(self, name, taps, span, seed):
        self.rate, self.pam2, self.scale, self.event = CASES[name]
        self.mid_reset = self.event == "reset"
        self.reset_window = (-1, -1)
        self.restart = None
        self.unknown = None
        self.taken = set()
        self.taps = taps
        self.span = span
        self.rng = random.Random(seed)
        self.step = 2 if self.rate else 1
        self.rate_change = None
        self.model = SlicerRef(taps, self.pam2)
        self.cycles = {}
        self.tables = {}
        self.reads = []
        self.writes = []
        self.swaps = []
        self.updates = {}
        self.inits = set()
        self.fext_epochs = [(0, self.zero_fext())]

    # Timeline
    # With a rate change, beats before rate_change[1] keep the old step
    def beat(self, n):
        if self.rate_change is None or n < self.rate_change[1]:
            return FIRST_BEAT + self.step * n
        last_old = FIRST_BEAT + self.step * (self.rate_change[1] - 1)
        return last_old + (3 - self.step) * (n - self.rate_change[1] + 1)

    def rate_at(self, cycle):
        if self.rate_change is not None and cycle >= self.beat(self.rate_change[0]):
            return 1 - self.rate
        return self.rate

    def mark_cycle(self, start):
        return self.beat(start - FFE_PRE) - (FFE_OUT_LAT - 1)

    def first_start_after(self, cycle):
        start = FFE_PRE
        while self.mark_cycle(start) < cycle:
            start += 1
        return start

    def use_cycle(self, n, tap):
        if tap == 1:
            return self.beat(n) + 2
        if tap == 2:
            return self.beat(n) + 1
        if tap <= 4:
            return self.beat(n)
        return self.beat(n - tap) + DEC_OFFSET

    # Random values
    def coef(self, tap):
        if self.scale == "full":
            return self.rng.randrange(-(1 << (COEF_W - 1)), 1 << (COEF_W - 1))
        bits = 13 if tap == 1 else 10
        return self.rng.randrange(-(1 << bits), 1 << bits)

    def fext_coef(self):
        if self.scale == "full":
            return self.rng.randrange(-(1 << (COEF_W - 1)), 1 << (COEF_W - 1))
        return self.rng.randrange(-(1 << 10), 1 << 10)

    def zero_fext(self):
        return [[[0] * FEXT_TABLE_LAGS for _ in range(3)] for _ in range(PAIRS)]

    def random_fext(self):
        return [[[self.fext_coef() for _ in range(FEXT_TABLE_LAGS)] for _ in range(3)]
                for _ in range(PAIRS)]

    def y_value(self):
        if self.scale == "full":
            return self.rng.randrange(-(1 << (FFE_OUT_W - 1)), 1 << (FFE_OUT_W - 1))
        return self.rng.randrange(-17 << 14, 17 << 14)

    def tail_value(self):
        if self.scale == "full":
            return self.rng.randrange(-TAIL_BOUND, TAIL_BOUND + 1)
        return self.rng.randrange(-1 << 16, 1 << 16)

    def fext_for(self, n):
        current = self.fext_epochs[0][1]
        for start, fext in self.fext_epochs:
            if start <= n:
                current = fext
        return current

    def table_word(self, fext, lags):
        """fext_table with lags in `lags` from fext, others zero."""
        word = 0
        for p in range(PAIRS):
            for s in range(3):
                path = 3 * p + s
                for l in range(FEXT_TABLE_LAGS):
                    if l not in lags:
                        continue
                    for m, value in enumerate(odd_multiples(fext[p][s][l])):
                        at = ((path * FEXT_TABLE_LAGS + l) * 8 + m) * PROD_W
                        word |= (value & ((1 << PROD_W) - 1)) << at
        return word

    # Scheduling
    def write_set(self, cycle, values, masks=None):
        for p in range(PAIRS):
            for t in range(self.taps):
                mask = 0b111 if masks is None else masks[p][t]
                self.writes.append((cycle, OFS_DFE + STRIDE * p + t, values[p][t] & 0x3FFFF, mask))
                cycle += 1
        return cycle

    def foreign_writes(self, cycle):
        addresses = [0x000, OFS_DFE - 1, OFS_DFE + PAIRS * STRIDE, 0xD00]
        if self.taps < STRIDE:
            addresses.append(OFS_DFE + self.taps)
        for address in addresses:
            self.writes.append((cycle, address, self.rng.randrange(1 << COEF_W), 0b111))
            cycle += 1
        return cycle

    def swap(self, cycle, swap_class):
        start = self.first_start_after(cycle)
        self.swaps.append((start, swap_class))
        return start, start + self.span

    def race(self, cycle):
        """Shadow writes, each read back in the cycle it is presented and in
        the next. Only the second read sees it."""
        for _ in range(RACE_WORDS):
            pair = self.rng.randrange(PAIRS)
            tap = self.rng.randrange(self.taps)
            address = OFS_DFE + STRIDE * pair + tap
            self.writes.append((cycle, address, self.coef(tap + 1) & 0x3FFFF, 0b111))
            self.reads.append((cycle, 1, address))
            self.reads.append((cycle + 1, 1, address))
            self.taken.update((cycle, cycle + 1))
            cycle += 3
        return cycle

    def build_restart(self):
        """Only DFE taps 1 to 4 set, so the unreset tail chain holds zero by
        the reset, and every decision after it is known from the first."""
        rng = self.rng
        zero = [[0] * self.taps for _ in range(PAIRS)]
        table_only = [[0] * self.taps for _ in range(PAIRS)]
        for p in range(PAIRS):
            for t in range(TABLE_TAPS):
                while table_only[p][t] == 0:
                    table_only[p][t] = self.coef(t + 1)

        cycle = self.write_set(FIRST_BEAT, zero)
        cycle = self.foreign_writes(cycle)
        _, m1 = self.swap(cycle + 2, SWAP_RX)
        self.check_from = m1

        cycle = self.write_set(self.beat(m1) + 6, table_only)
        _, m2 = self.swap(cycle + 2, SWAP_RX)
        self.fext_epochs.append((m2, self.random_fext()))

        # Reset, then restart the history at the first beat after it
        first = m2 + self.taps + 40
        low, high = self.beat(first), self.beat(first) + MID_RESET_CYCLES - 1
        self.reset_window = (low, high)
        restart = first
        while self.beat(restart) <= high:
            restart += 1
        killed = first
        while killed > 0 and self.beat(killed - 1) + OUT_OFFSET >= low:
            killed -= 1
        self.unknown = (killed, restart)
        self.restart = (low, restart)
        self.symbols = restart + 200

        # Updates after the reset take their regressors from the cleared history
        for n in range(restart, self.symbols - 60):
            if rng.random() < 0.5:
                continue
            self.updates[n] = (rng.randrange(1, 1 << PAIRS), rng.randrange(1 << PAIRS),
                               rng.randrange(12, 31))

    def build(self):
        if self.event == "restart":
            self.build_restart()
        else:
            self.build_traffic()
        self.plan_reads()

    def build_traffic(self):
        rng = self.rng
        zero = [[0] * self.taps for _ in range(PAIRS)]
        set_a = [[self.coef(t + 1) for t in range(self.taps)] for _ in range(PAIRS)]
        set_b = [[self.coef(t + 1) for t in range(self.taps)] for _ in range(PAIRS)]
        masks_b = [[rng.choice([0b111] * 12 + [0b001, 0b010, 0b100, 0b011, 0b110])
                    for _ in range(self.taps)] for _ in range(PAIRS)]

        # Zero set first: it flushes whatever the banks held at power-up
        cycle = self.write_set(FIRST_BEAT, zero)
        cycle = self.foreign_writes(cycle)
        _, m1 = self.swap(cycle + 2, SWAP_RX)
        self.check_from = m1

        cycle = self.write_set(self.beat(m1) + 6, set_a)
        if self.event == "race":
            cycle = self.race(cycle)
        s2, m2 = self.swap(cycle + 2, SWAP_RX)
        self.fext_epochs.append((m2, self.random_fext()))
        ignored = self.first_start_after(self.beat(m2 + 40))
        self.swaps.append((ignored, SWAP_TX))

        epoch2_end = m2 + 30 + (300 if self.span > 100 else 120)
        # Zero taps across a rate change, so that the decisions it leaves
        # undefined feed nothing back
        if self.event == "rate":
            set_b, masks_b = zero, None
        cycle = self.write_set(self.beat(m2 + 20), set_b, masks_b)
        s3, m3 = self.swap(max(cycle, self.beat(epoch2_end)) + 2, SWAP_BOTH)
        self.fext_epochs.append((m3, self.zero_fext() if self.event == "rate" else self.random_fext()))
        self.symbols = m3 + (300 if self.span > 100 else 120)
        epoch3_end = self.symbols - 60

        # Reset in mid-traffic: storage must survive it, and a swap to the
        # zero set after it makes the decisions known again
        if self.mid_reset:
            cycle = self.write_set(self.beat(m3) + 6, zero)
            first = max(m3 + (150 if self.span > 100 else 60), (cycle - FIRST_BEAT) // self.step + 4)
            self.reset_window = (self.beat(first), self.beat(first) + MID_RESET_CYCLES - 1)
            self.unknown = (first - 4, None)
            _, m4 = self.swap(self.reset_window[1] + 30, SWAP_RX)
            self.unknown = (first - 4, m4)
            self.fext_epochs.append((m4, self.zero_fext()))
            self.symbols = m4 + 100
            epoch3_end = first - 40

        # Rate change into running traffic. Decisions in the pipeline at the
        # change and those on the old cadence after it are undefined. A swap
        # at the new rate then brings in set A again with feedback.
        windows = [(m2 + 30, s3 - 40), (m3 + 30, epoch3_end)]
        if self.event == "rate":
            change = m3 + (150 if self.span > 100 else 60)
            switch = change + RATE_LAG_BEATS
            self.rate_change = (change, switch)
            killed = change
            while killed > 0 and self.beat(killed - 1) + OUT_OFFSET + 2 >= self.beat(change):
                killed -= 1
            self.unknown = (killed, switch + 3)
            cycle = self.write_set(self.beat(switch + 10), set_a)
            _, m4 = self.swap(cycle + 2, SWAP_RX)
            self.fext_epochs.append((m4, self.random_fext()))
            self.symbols = m4 + (300 if self.span > 100 else 120)
            windows = [(m2 + 30, s3 - 40), (m4 + 30, self.symbols - 60)]

        # Updates away from the swaps, as the adapter freezes around them
        for first, last in windows:
            for n in range(first, last):
                if rng.random() < 0.5:
                    continue
                if self.scale == "full":
                    shift = rng.choice([0, 1, 2, 3, 8, 12])
                else:
                    # The adapter never enables an update at shift 31
                    shift = rng.randrange(12, 31)
                enable = rng.randrange(1, 1 << PAIRS)
                negative = rng.randrange(1 << PAIRS)
                self.updates[n] = (enable, negative, shift)

        if self.event == "init":
            self.plan_inits(windows)

    def plan_inits(self, windows):
        """Initialization pulses inside the update windows, on beat and off
        beat, next to updates but never in the cycle of one, as INIT allows.
        One more before the first swap clears live taps never written."""
        rng = self.rng
        self.inits.add(FIRST_BEAT + 1)
        update_cycles = {self.beat(n) + UPDATE_OFFSET for n in self.updates}
        for first, last in windows:
            for _ in range(3):
                n = rng.randrange(first + 10, last - 10)
                cycle = self.beat(n) + UPDATE_OFFSET + rng.randrange(-1, 2)
                if cycle in update_cycles:
                    cycle += 1 if cycle + 1 not in update_cycles else -1
                if cycle not in update_cycles:
                    self.inits.add(cycle)

    def plan_reads(self):
        """Reads anywhere outside the wavefronts, and every word at the end"""
        rng = self.rng
        busy = []
        for start, swap_class in self.swaps:
            if swap_class != SWAP_TX:
                busy.append((self.mark_cycle(start) - 2, self.beat(start + self.span) + 4))
        busy.append((self.reset_window[0] - RD_LAT - 1, self.reset_window[1] + 1))
        self.end_cycle = self.beat(self.symbols) + 12
        for cycle in range(self.beat(self.check_from) + 6, self.beat(self.symbols - 40)):
            if cycle in self.taken:
                continue
            if any(low <= cycle <= high for low, high in busy) or rng.random() > 0.15:
                continue
            if rng.random() < 0.1:
                address = rng.choice([0x000, OFS_DFE - 1, OFS_DFE + PAIRS * STRIDE, 0xFFF,
                                      OFS_DFE + self.taps, rng.randrange(1 << 12)])
            else:
                address = OFS_DFE + STRIDE * rng.randrange(PAIRS) + rng.randrange(self.taps)
            self.reads.append((cycle, rng.randrange(2), address))
        cycle = self.end_cycle
        for bank in (0, 1):
            for p in range(PAIRS):
                for t in range(STRIDE):
                    self.reads.append((cycle, bank, OFS_DFE + STRIDE * p + t))
                    cycle += 1
        for address in (OFS_DFE - 1, OFS_DFE + PAIRS * STRIDE, 0x000, 0xFFF):
            self.reads.append((cycle, 0, address))
            cycle += 1
        self.end_cycle = cycle + 8

    # Evaluation, in cycle order
    def run(self):
        rng = self.rng
        total = self.end_cycle
        step = self.step
        low, high = self.reset_window
        in_reset = lambda c: c < RESET_CYCLES or low <= c <= high  # noqa: E731
        beats = {self.beat(n): n for n in range(self.symbols) if not in_reset(self.beat(n))}
        # The soft value and error raise no overflow for the first SEC_FLUSH
        # decisions after a reset, nor for the PRE beats ahead of them
        hold = self.span - SWAP_LEAD + FLUSH_EXTRA + FFE_PRE
        # Decisions this far short of the flush keep level 0
        held_until = hold - max(self.taps, FEXT_REACH)
        first_after = next((n for n in range(self.symbols) if self.beat(n) > high), 0) if high >= 0 else 0
        decide_at = {self.beat(n) + 2: n for n in range(self.symbols)}
        update_at = {self.beat(n) + UPDATE_OFFSET: n for n in self.updates}
        swap_at = {}
        for start, swap_class in self.swaps:
            if swap_class != SWAP_TX:
                swap_at[self.beat(start + self.span - 1) + 3] = start + self.span
        marks = {self.mark_cycle(start): swap_class for start, swap_class in self.swaps}
        writes = {w[0]: w for w in self.writes}
        reads = {r[0]: r for r in self.reads}
        y = {n: [self.y_value() for _ in range(PAIRS)] for n in range(self.symbols)}
        tail = {n: [self.tail_value() for _ in range(PAIRS)] for n in range(self.symbols)}
        if self.event == "restart":
            tail = {n: [0] * PAIRS for n in range(self.symbols)}

        # fext_table: lags 3 and 4 switch in the S1 cycle of decision M,
        # lag 2 one cycle later
        tables = {0: self.table_word(self.fext_epochs[0][1], (0, 1, 2))}
        for (start, fext), (_, old) in zip(self.fext_epochs[1:], self.fext_epochs):
            tables[self.beat(start)] = self.table_word(fext, (1, 2)) | self.table_word(old, (0,))
            tables[self.beat(start) + 1] = self.table_word(fext, (0, 1, 2))

        expect = {c: dict(check=0, dec_valid=0, level=0, out_valid=0, data=0, error=0, read=0, ovf=0)
                  for c in range(total + LAT)}
        swap_class = SWAP_RX
        lines = []
        for cycle in range(total):
            e = expect[cycle]
            if self.restart and cycle == self.restart[0]:
                self.model.restart(self.restart[1])
            if cycle == low:
                self.model.reset_dither()
            if cycle >= RESET_CYCLES:
                e["check"] |= CHECK_VALID
            if cycle >= RESET_CYCLES + RD_LAT and cycle - RD_LAT not in reads:
                e["check"] |= CHECK_READ
            if cycle in swap_at:
                for bank in self.model.banks:
                    bank.swap(swap_at[cycle])

            # A read samples the banks one cycle after it is presented, and
            # sees writes presented up to the cycle before it
            if cycle - 1 in reads:
                _, bank, address = reads[cycle - 1]
                offset = address - OFS_DFE
                value, known = 0, True
                if 0 <= offset < PAIRS * STRIDE and offset % STRIDE < self.taps:
                    pair, tap = divmod(offset, STRIDE)
                    model = self.model.banks[pair]
                    if bank:
                        value = model.shadow[tap]
                    else:
                        epoch = model.epochs[-1]
                        at = max(i for i, c in enumerate(epoch["cycles"]) if c <= cycle)
                        live = epoch["values"][at][tap]
                        value = None if live is None else upper(live)
                    known = value is not None
                if known:
                    r = expect[cycle - 1 + RD_LAT]
                    r["check"] |= CHECK_READ
                    r["read"] = value & ((1 << COEF_W) - 1)
            if cycle - 1 in writes:
                _, address, data, mask = writes[cycle - 1]
                offset = address - OFS_DFE
                if 0 <= offset < PAIRS * STRIDE and offset % STRIDE < self.taps:
                    pair, tap = divmod(offset, STRIDE)
                    self.model.banks[pair].write(tap, wrap(data, COEF_W), mask)

            # Decision n is complete in its S3 cycle
            if cycle in decide_at:
                n = decide_at[cycle]
                unknown = self.unknown is not None and self.unknown[0] <= n < self.unknown[1]
                since_reset = n - (first_after if n >= first_after else 0)
                held = since_reset < held_until
                out = self.model.decide(n, y[n], tail[n], self.fext_for(n), self.use_cycle, unknown, held)
                known = all(o[4] for o in out) and n >= self.check_from
                d = expect[self.beat(n) + DEC_OFFSET]
                o = expect[self.beat(n) + OUT_OFFSET]

                # A reset kills every beat still in the pipeline. Valid is
                # registered, so a beat due in the first reset cycle still shows.
                if not (self.beat(n) <= high and self.beat(n) + DEC_OFFSET > low):
                    d["dec_valid"] = 1
                if not (self.beat(n) <= high and self.beat(n) + OUT_OFFSET > low):
                    o["out_valid"] = 1
                if known:
                    d["check"] |= CHECK_LEVEL
                    d["level"] = int(hexfield([0 if held else 2 * i - 15 for i, *_ in out], LEVEL_W), 16)
                    o["check"] |= CHECK_OUT | CHECK_OVF
                    o["data"] = int(hexfield([(i << 16) | (s & 0xFFFF) for i, s, *_ in out], 20), 16)
                    o["error"] = int(hexfield([err for _, _, err, *_ in out], 16), 16)
                    if since_reset >= hold:
                        o["ovf"] |= int(any(c for *_, c, _ in out))
            if cycle in self.inits:
                for bank in self.model.banks:
                    bank.clear(cycle)
            if cycle in update_at:
                n = update_at[cycle]
                enable, negative, shift = self.updates[n]
                for p in range(PAIRS):
                    if enable >> p & 1:
                        clipped = self.model.update(n, p, cycle, shift, bool(negative >> p & 1))
                        expect[cycle + 1]["ovf"] |= int(clipped)
                        expect[cycle + 1]["check"] |= CHECK_OVF
            if cycle > self.beat(self.check_from) + OUT_OFFSET and not (
                    self.unknown is not None
                    and self.beat(self.unknown[0]) <= cycle <= self.beat(self.unknown[1]) + OUT_OFFSET):
                e["check"] |= CHECK_OVF

            # Stimulus
            if cycle in tables:
                lines.append(f"F {tables[cycle]:0{PATHS * FEXT_TABLE_LAGS * 8 * PROD_W // 4}x}")
            valid = int(cycle in beats)
            if valid:
                n = beats[cycle]
                ffe = hexfield(y[n], FFE_OUT_W)
                ftail = hexfield(tail[n], SLICE_W)
            else:
                ffe = hexfield([rng.randrange(1 << FFE_OUT_W) for _ in range(PAIRS)], FFE_OUT_W)
                ftail = hexfield([rng.randrange(1 << SLICE_W) for _ in range(PAIRS)], SLICE_W)
            mark = int(cycle in marks)
            if mark:
                swap_class = marks[cycle]
            wr = writes.get(cycle)
            rd = reads.get(cycle)
            upd = (0, 0, rng.randrange(32))
            if cycle in update_at:
                upd = self.updates[update_at[cycle]]
            fields = [
                int(in_reset(cycle)), self.rate_at(cycle), self.pam2, valid, ffe, ftail, mark, swap_class,
                int(wr is not None), wr[1] if wr else rng.randrange(1 << 12),
                wr[2] if wr else rng.randrange(1 << COEF_W), wr[3] if wr else rng.randrange(8),
                int(rd is not None), rd[1] if rd else rng.randrange(2),
                rd[2] if rd else rng.randrange(1 << 12), upd[0], upd[1], upd[2],
                int(cycle in self.inits),
            ]
            lines.append(("C", cycle, fields))
        return lines, expect

    def write(self, path):
        lines, expect = self.run()
        with open(path, "w") as out:
            out.write(f"# generated by dv/unit/slicer/slicer_case.py, {self.symbols} symbols\n")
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
    parser.add_argument("--taps", type=int, default=sec("DFE_TAPS"))
    parser.add_argument("--span", type=int, default=sec("ECHO_TAPS") + sec("SWAP_LEAD"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    case = Case(args.case, args.taps, args.span, args.seed)
    case.build()
    case.write(args.out)
    print(f"{args.case}: {case.symbols} symbols, {case.end_cycle} cycles, "
          f"{len(case.updates)} updates, {len(case.inits)} initializations, "
          f"{len(case.reads)} reads -> {args.out}")


if __name__ == "__main__":
    sys.exit(main())
