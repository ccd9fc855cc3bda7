#!/usr/bin/env python3
"""Writes one test case for the THP build's FEXT path as sec_top wires it:
sec_fext_rebuild feeding sec_fext, checked against the reference model."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))
from dv.model.fext_thp import fext, rebuild  # noqa: E402
from dv.model.params import PATHS, sec  # noqa: E402
from rebuild_case import CASES, Case, pack  # noqa: E402

COEF_W = sec("COEF_W")
GUARD_W = sec("GUARD_W")
LIVE_W = sec("LIVE_W")
UNFOLD_W = sec("UNFOLD_W")
FEXT_TAPS = sec("FEXT_TAPS")
GROUPS = sec("UPDATE_GROUPS")
FIRST_LAG = sec("FEXT_FIRST_LAG")
LAG4 = sec("FEXT_REBUILT_LAG")
TABLE_TAPS = LAG4 - FIRST_LAG

# The chain and the lag 4 registers are data and keep what they held before a
# reset, so the first decisions of a segment are not checked
SETTLE = 40


class WiredCase(Case):

    def fext_set(self):
        """FEXT codes by path and tap, with full-scale and small taps mixed"""
        codes = np.zeros((PATHS, FEXT_TAPS), dtype=np.int64)
        limit = 1 << (COEF_W - 1)
        for path in range(PATHS):
            for k in range(FEXT_TAPS):
                pick = self.rng.random()
                if pick < 0.1:
                    codes[path, k] = self.rng.choice([-limit, limit - 1])
                elif pick < 0.6:
                    codes[path, k] = self.rng.randrange(-limit, limit)
                else:
                    codes[path, k] = self.rng.randrange(-(1 << 12), 1 << 12)
        return codes

    def lag4_updates(self, codes, count):
        """Group writes that change lag 4 under running decisions, keyed by cycle"""
        entry, group = divmod(LAG4 - FIRST_LAG, GROUPS)
        quiet = {c for c, row in enumerate(self.cycles) if row["reset"]}
        quiet |= {c + 1 for c in quiet}
        open_cycles = [c for c in range(64, len(self.cycles) - 8) if c not in quiet]
        current = codes.copy()
        limit = 1 << (COEF_W - 1)
        updates = {}
        for cycle in sorted(self.rng.sample(open_cycles, count)):
            mask = self.rng.randrange(1, 1 << PATHS)
            for path in range(PATHS):
                if mask >> path & 1:
                    current[path, entry * GROUPS + group] = self.rng.randrange(-limit, limit)
            updates[cycle] = (group, mask, current.copy())
        return updates

    def expect_fext(self, codes, updates=None):
        """Sum of the tail and the lag 4 products per pair, keyed by the check cycle"""
        sets = np.zeros((len(self.cycles), 4, self.set.shape[1]), dtype=np.int64)
        current = np.zeros(self.set.shape, dtype=np.int64)
        for cycle in range(len(self.cycles)):
            for p, k, value in self.writes.get(cycle, []):
                current[p, k] = value
            sets[cycle] = current

        # Lags 2 and 3 are level tables that the slicer reads, so they are
        # left out of the sum
        late = codes.copy()
        late[:, :TABLE_TAPS] = 0
        expected = {}
        segment = []
        for cycle, row in enumerate(self.cycles + [dict(reset=1)]):
            if row["reset"]:
                if segment:
                    cycles = np.array(segment)
                    unfolded = np.array([self.cycles[c]["level"] for c in cycles])
                    track = np.array([self.cycles[c - 1]["track"] and not self.cycles[c - 1]["reset"]
                                      for c in cycles], dtype=bool)
                    _, operand = rebuild(unfolded, track, sets[cycles - 1], sets[cycles, :, 0])
                    terms = fext(unfolded, operand, late)
                    if updates:
                        terms = terms + self.lag4_terms(unfolded, operand, codes, updates, cycles)
                    for index in range(SETTLE, len(cycles)):
                        expected[cycles[index] - 2] = terms[index]
                segment = []
            elif row["valid"]:
                segment.append(cycle)
        return expected

    def lag4_terms(self, unfolded, operand, codes, updates, cycles):
        """Change of the lag 4 terms from the first set to the set each decision uses

        A write lands at the end of its cycle, and decision n takes lag 4 as
        it stands in T0(n + 8) + 8, three cycles before it enters the rebuild."""
        column = LAG4 - FIRST_LAG
        versions = [codes[:, column]] + [updates[c][2][:, column] for c in sorted(updates)]
        starts = np.array([0] + [c + 1 for c in sorted(updates)])
        used = np.searchsorted(starts, cycles - 3, side="right") - 1

        def lag4_only(values):
            only = np.zeros_like(codes)
            only[:, column] = values
            return fext(unfolded, operand, only)

        first = lag4_only(versions[0])
        terms = np.zeros_like(first)
        for version in np.unique(used):
            if version:
                chosen = used == version
                terms[chosen] = (lag4_only(versions[version]) - first)[chosen]
        return terms

    def write_wired(self, path, update_count=0):
        codes = self.fext_set()
        updates = self.lag4_updates(codes, update_count) if update_count else {}
        expected = self.expect_fext(codes, updates)
        lines = [f"# THP FEXT path case, rate {'200' if self.rate else '400'} MBd, {len(expected)} checks"]

        # Group writes of the live FEXT bank in the first cycles after reset
        for group in range(GROUPS):
            words = []
            for path_index in range(PATHS):
                for entry in range(2):
                    k = GROUPS * entry + group
                    value = int(codes[path_index, k]) << GUARD_W if k < FEXT_TAPS else 0
                    words.append(value)
            lines.append(f"G {group} {pack(words, LIVE_W)}")

        valid_cycles = {c for c, row in enumerate(self.cycles) if row["valid"] and not row["reset"]}
        for cycle, row in enumerate(self.cycles):
            for p, k, value in self.writes.get(cycle, []):
                lines.append(f"S {p} {k} {value & ((1 << COEF_W) - 1):x}")
            ffe = int(cycle + 3 in valid_cycles)
            terms = expected.get(cycle)
            check = int(terms is not None)
            values = " ".join(str(int(v)) for v in (terms if check else [0, 0, 0, 0]))
            if cycle in updates:
                group, mask, current = updates[cycle]
                words = []
                for path_index in range(PATHS):
                    for entry in range(2):
                        k = GROUPS * entry + group
                        words.append(int(current[path_index, k]) << GUARD_W if k < FEXT_TAPS else 0)
                lines.append(f"W {group} {mask:x} {pack(words, LIVE_W)}")
            lines.append(f"C {row['reset']} {self.rate} {row['track']} {int(row['valid'])} "
                         f"{pack(row['level'], UNFOLD_W)} {ffe} {check} {values}")
        lines.append("E")
        Path(path).write_text("\n".join(lines) + "\n")
        return len(expected)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--rate", type=int, choices=[400, 200], required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--updates", type=int, default=0,
                        help="group writes of lag 4 under running decisions")
    args = parser.parse_args(argv)
    case = WiredCase(CASES[f"rebuild_{args.rate}"], args.seed)
    case.plan()
    checks = case.write_wired(args.out, args.updates)
    print(f"wired {args.rate}: {checks} decisions checked")
    return 0


if __name__ == "__main__":
    sys.exit(main())
