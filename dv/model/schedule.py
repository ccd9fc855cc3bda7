"""Beat and cycle bookkeeping: reset segments, beat cycles, latencies and swap timing."""

import bisect
from dataclasses import dataclass

import numpy as np

from .params import sec

LAT_CYCLES = sec("LAT_CYCLES")
TXDAC_LAT = sec("TXDAC_LAT")
SWAP_DELAY = sec("SWAP_DELAY")
SWAP_DRAIN = sec("SWAP_DRAIN")
SWAP_LEAD = sec("SWAP_LEAD")

# A register write taken in cycle w may or may not reach a beat of cycle
# w - CONFIG_EARLY to w + CONFIG_LATE, and reaches every later beat. Each
# unit samples its setting at its own pipeline stage, so a beat in that
# window can even see one field old and another new.
CONFIG_EARLY = 1
CONFIG_LATE = 4
# The same write shows in a register read-back and on irq within this many
# cycles after the earliest cycle.
REGISTER_SLACK = 2

# Output valids are registered, so a beat due in the first cycle of a reset
# still leaves and the outputs are idle from the cycle after it.
NEVER = float("inf")


@dataclass
class SegmentTiming:
    """One stretch of cycles between resets."""

    start: int
    stop: float
    beats: np.ndarray
    tx_beats: np.ndarray

    def first_beat_from(self, cycle):
        """Index of the first sample beat in or after cycle."""
        return int(np.searchsorted(self.beats, cycle, side="left"))

    def beat_cycle(self, index):
        return int(self.beats[index]) if 0 <= index < len(self.beats) else NEVER

    def decision_cycles(self, pre, end):
        """Cycles of decisions 0, 1, ... that leave by the first reset cycle and the end."""
        cycles = self.beats[pre:] + LAT_CYCLES
        keep = (cycles <= self.stop) & (cycles <= end)
        count = int(np.argmin(keep)) if not keep.all() else len(cycles)
        return cycles[:count]

    def lead_cycles(self, pre, end):
        """Cycles of the beats that follow sample beats 0 to pre - 1 and carry no decision."""
        cycles = self.beats[:pre] + LAT_CYCLES
        return cycles[(cycles <= self.stop) & (cycles <= end)]

    def txdac_cycles(self, end):
        cycles = self.tx_beats + TXDAC_LAT
        keep = (cycles <= self.stop) & (cycles <= end)
        count = int(np.argmin(keep)) if not keep.all() else len(cycles)
        return cycles[:count]


class Schedule:
    """Splits a run at its resets and answers timing questions."""

    def __init__(self, inputs, resets, end):
        self.resets = sorted(set(resets))
        self.end = end
        starts = [r + 1 for r in self.resets if r + 1 not in set(self.resets)]
        self.segments = []
        reset_set = set(self.resets)
        for start in starts:
            later = bisect.bisect_left(self.resets, start)
            stop = self.resets[later] if later < len(self.resets) else NEVER
            beats = [c for c, sv, _, _, _ in inputs if start <= c < stop and sv and c not in reset_set]
            tx_beats = [c for c, _, _, tv, _ in inputs if start <= c < stop and tv and c not in reset_set]
            self.segments.append(SegmentTiming(start, stop, np.array(beats, dtype=np.int64),
                                               np.array(tx_beats, dtype=np.int64)))
        self._starts = [s.start for s in self.segments]

    def in_reset(self, cycle):
        index = bisect.bisect_left(self.resets, cycle)
        return index < len(self.resets) and self.resets[index] == cycle

    def segment_of(self, cycle):
        """Number of the segment that holds cycle, or None in or before reset."""
        if self.in_reset(cycle):
            return None
        number = bisect.bisect_right(self._starts, cycle) - 1
        return number if number >= 0 else None

    def swap(self, number, write_cycle, build):
        """Timing of a swap taken in write_cycle.

        Returns i0, S, M and the end cycle of the receive class, then S
        counted in s_txsym beats and the end cycle of the precoder class.
        """
        segment = self.segments[number]
        i0 = segment.first_beat_from(write_cycle + SWAP_DELAY)
        start = i0 + SWAP_DRAIN
        switch = start + build.echo_taps + SWAP_LEAD
        done = segment.beat_cycle(switch + build.ffe_pre) + LAT_CYCLES
        tx_start = int(np.searchsorted(segment.tx_beats, write_cycle + SWAP_DELAY, side="left")) + SWAP_DRAIN
        tx_done = NEVER
        if tx_start < len(segment.tx_beats):
            tx_done = int(segment.tx_beats[tx_start]) + TXDAC_LAT
        return i0, start, switch, done, tx_start, tx_done
