"""Checks a top-level run trace against the reference model.

Usage: python3 -m dv.model.check TRACE [--echo-taps N ...]
"""

import argparse
import bisect
import sys
from dataclasses import dataclass, field

import numpy as np

from .adapt import ANY_WORD, LiveBank, SegmentData, SegmentEngine
from .coef import decode
from .fixed import sign_extend, unpack
from .params import PAIRS, TRACE_PARAMS, Build, sec
from .regs import OKAY, SLVERR, RegisterFile
from .schedule import CONFIG_EARLY, CONFIG_LATE, LAT_CYCLES, NEVER, Schedule
from .sec_model import TransmitHistory, decision_word, txdac_word
from .sequencer import QUIET, STATE_NAMES
from .trace import TraceError
from .trace import read as read_trace

SAMPLE_W = sec("SAMPLE_W")
SYM_IDX_W = sec("SYM_IDX_W")
DEC_W = sec("DEC_W")
SOFT_W = sec("SOFT_W")
TXDAC_W = sec("TXDAC_W")
# symbols around a DELAY change that the specification leaves undefined
DELAY_SPAN = (1 << sec("BULK_W")) - 1 + (1 << sec("ALIGN_W")) - 1


class Mismatch(Exception):
    pass


@dataclass
class Watch:
    """One live coefficient followed over a stretch of cycles."""

    address: int
    where: tuple
    first: int
    last: int
    changes: list = field(default_factory=list)

    def report(self, run, out):
        name, row, tap = self.where
        print(f"WATCH live {name} row {row} tap {tap} (window word {self.address:x}), "
              f"cycles {self.first} to {self.last}", file=out)
        for cycle, cause, (value, known), state, gear, frozen in self.changes:
            shown = f"{value >> sec('GUARD_W'):+d} ({value:+d} with guard bits)" if known else "unknown"
            print(f"WATCH   end of cycle {cycle}: {cause} -> {shown}; state {STATE_NAMES.get(state, state)}, "
                  f"gear {gear}{', frozen' if frozen else ''}", file=out)
        offset = self.address & ((1 << sec("WIN_OFS_W")) - 1)
        for read in run.reads:
            if read["address"] & ((1 << sec("WIN_OFS_W")) - 1) == offset and \
                    self.first <= read["cycle"] and read["taken"] <= self.last:
                value = int(sign_extend(read["data"] & 0x3FFFF, sec("COEF_W")))
                print(f"WATCH   read of {read['address']:x} taken in cycle {read['taken']}, returned in cycle "
                      f"{read['cycle']}: {value:+d}", file=out)


@dataclass
class SegmentState:
    config: list = field(default_factory=list)
    thp_epochs: list = field(default_factory=list)
    undefined: list = field(default_factory=list)
    quiet_windows: list = field(default_factory=list)
    notes: list = field(default_factory=list)


def datapath_config(regs):
    return (
        tuple(int(sign_extend(regs.get(f"TRIM_{p}", "OFFSET"), sec("OFFSET_W"))) for p in range(PAIRS)),
        tuple(regs.get(f"TRIM_{p}", "GAIN") for p in range(PAIRS)),
        tuple(regs.get(f"DELAY_{p}", "BULK") for p in range(PAIRS)),
        tuple(regs.get(f"DELAY_{p}", "ALIGN") for p in range(PAIRS)),
        bool(regs.get("CTRL", "QUIET")),
        regs.get("CLIP_CFG", "LEVEL"),
        regs.get("CTRL", "RATE"),
    )


# read-back fields whose value the model follows cycle by cycle
STATUS_MASK = ((1 << sec("STATE_W")) - 1) << sec("STAT_STATE_LSB") | 1 << sec("STAT_SWAP_PENDING") \
    | 1 << sec("STAT_INIT_BUSY") | 1 << sec("STAT_CAPTURE_BUSY") | 1 << sec("STAT_LOCK") | 1 << sec("STAT_FROZEN") \
    | 1 << sec("STAT_SET_READY") | 1 << sec("STAT_PRECODER_ARMED")
IRQ_FIXED = 1 << sec("IRQ_SWAP_DONE") | 1 << sec("IRQ_TRAIN_FAIL") | 1 << sec("IRQ_DIVERGE") \
    | 1 << sec("IRQ_TRAIN_DONE") | 1 << sec("IRQ_CAPTURE_DONE") | 1 << sec("IRQ_LOCK_LOST") \
    | 1 << sec("IRQ_OVF_TIMING") | 1 << sec("IRQ_SET_READY")
# Datapath overflows below SEC_FLUSH are held off, so the bits read 0 in a run
# where the model sees no saturation from the flush on
IRQ_DATAPATH = 1 << sec("IRQ_OVF_FFE") | 1 << sec("IRQ_OVF_SLICER")


def compared_mask(address):
    """Bits of a read word the checker compares, or None for a word it leaves alone."""
    if address >> 12 in (sec("LIVE_BASE") >> 12, sec("SHADOW_BASE") >> 12):
        return 0xFFFFFFFF
    if sec("REG_MSE0") <= address < sec("REG_MSE0") + PAIRS or sec("REG_SNR0") <= address < sec("REG_SNR0") + PAIRS:
        return 0xFFFFFFFF
    if address == sec("REG_PHASE"):
        return 0xFFFFFFFF
    if address == sec("REG_STATUS"):
        return STATUS_MASK
    if address == sec("REG_IRQ_STATUS"):
        return IRQ_FIXED
    return None


class Run:
    """Replays one trace through the register model and the cycle-ordered engine."""

    def __init__(self, trace, build, flush_from=None, watch=None, refused=()):
        self.trace = trace
        # CTRL writes refused for a rate change around a swap, by the cycle they act as if taken in
        self.refused = set(refused)
        self.refused_before = frozenset(refused)
        self.watch = watch
        self.build = build
        self.flush_from = build.flush if flush_from is None else flush_from
        self.schedule = Schedule(trace.inputs, trace.resets, trace.end)
        self.inputs = {c: (sv, s, tv, t) for c, sv, s, tv, t in trace.inputs}
        self.states = [SegmentState() for _ in self.schedule.segments]
        self.regs = RegisterFile(build)
        self.live = LiveBank(build)
        self.swaps = []
        self.problems = []
        self.irq_points = []
        self.open_events = 0
        self.loop_open = 0
        self.segment_writes = [[] for _ in self.schedule.segments]
        self.timeline = []
        self.retrain = []
        self.acq_retries = []
        self.phases = []
        self.packets = []
        self.captures = []
        self.samples = {}
        self.reads = []
        self.engines = []
        # model response of each write beat, by the cycle it acts as if taken in
        self.write_results = {}

    # management side

    def replay(self):
        """Sorts the writes into segments and finds the datapath settings per beat.

        Commands, responses and swaps are judged later, cycle by cycle, because
        they depend on the sequencer."""
        scratch = RegisterFile(self.build)
        first_reset = min(self.schedule.resets, default=None)
        for write in self.trace.writes:
            cycle, address = write[0], write[1]
            number = self.schedule.segment_of(cycle)
            if first_reset is None or cycle < first_reset or number is None:
                raise Mismatch(f"cycle {cycle}: write to {address:x} taken while reset is high or before the first reset")
            self.segment_writes[number].append(write)
        for number, segment in enumerate(self.schedule.segments):
            scratch.reset()
            state = self.states[number]
            state.config.append((segment.start, datapath_config(scratch)))
            for cycle, address, data, byteenable in self.segment_writes[number]:
                if self.trace.draining(cycle) or cycle in self.refused_before:
                    continue
                before = datapath_config(scratch)
                scratch.swap_pending = False
                scratch.write(address, data & 0xFFFFFFFF, byteenable)
                after = datapath_config(scratch)
                if after != before:
                    self._config_change(number, cycle, before, after)
        self._match_reads()

    def _config_change(self, number, cycle, before, after):
        state = self.states[number]
        segment = self.schedule.segments[number]
        build = self.build
        state.config.append((cycle + CONFIG_LATE + 1, after))
        first = segment.first_beat_from(cycle - CONFIG_EARLY)
        last = segment.first_beat_from(cycle + CONFIG_LATE + 1) - 1
        # decisions left open, then residuals left open (both end exclusive)
        if after[2] != before[2] or after[3] != before[3]:
            # the chains hold products of the old alignment until they have flushed
            flushed = last + 1 + DELAY_SPAN + max(build.echo_taps, build.next_taps) + LAT_CYCLES
            state.undefined.append((first - DELAY_SPAN - build.ffe_pre - LAT_CYCLES, last + build.flush,
                                    first - DELAY_SPAN - LAT_CYCLES, flushed))
        elif after[0] != before[0] or after[1] != before[1]:
            state.undefined.append((first - build.ffe_pre, last + build.ffe_taps - build.ffe_pre, first, last + 1))
        running = segment.first_beat_from(cycle - CONFIG_EARLY - LAT_CYCLES) <= last
        if after[6] != before[6] and running:
            # beats already in the pipeline take the new rate, as for a beat off the cadence
            state.undefined.append((first - build.ffe_pre - LAT_CYCLES - 1, last + build.flush,
                                    first - LAT_CYCLES - 1, last + build.flush + build.ffe_pre))
        if after[4] != before[4]:
            state.quiet_windows.append((cycle - CONFIG_EARLY, cycle + CONFIG_LATE))

    def _quiet_from_trace(self, state, cycles, quiet):
        """Quiet per beat inside a quiet change window, read from m_txdac (a level is never 0)."""
        quiet = quiet.copy()
        for first, last in state.quiet_windows:
            for i in np.nonzero((cycles >= first) & (cycles <= last))[0]:
                word = self.trace.txdac.get(int(cycles[i]) + sec("TXDAC_LAT"))
                if word is not None:
                    quiet[i] = word == 0
        return quiet

    def irq_point(self, cycle, slack):
        status = self.regs.words[sec("REG_IRQ_STATUS")]
        enable = self.regs.words[sec("REG_IRQ_ENABLE")]
        self.irq_points.append((cycle, status, enable, slack))

    def raise_irq(self, bit, cycle):
        """A cause with a fixed cycle reads 1 from cycle on."""
        self.regs.raise_irq(1 << bit)
        self.irq_point(cycle, 0)

    def expected_irq(self, open_bits):
        """irq level changes [(cycle, level, slack)], or None where an enabled cause has open timing."""
        if any(enable & open_bits for _, _, enable, _ in self.irq_points):
            return None
        timeline = {}
        for cycle, status, enable, slack in sorted(self.irq_points, key=lambda point: point[0]):
            # irq is registered, so it follows the visible status by one cycle
            timeline[cycle + 1] = (int(bool(status & enable)), slack)
        for reset in self.schedule.resets:
            timeline[reset + 1] = (0, 0)
        changes = []
        level_now = 0
        for cycle in sorted(timeline):
            value, slack = timeline[cycle]
            if value != level_now and cycle <= self.trace.end:
                changes.append((cycle, value, slack))
                level_now = value
        return changes

    def precoder_swap(self, number, cycle, tx_start):
        """Precoder class of a swap: the banks exchange at once, v(S) on uses the new taps."""
        if not self.build.thp:
            return
        live, shadow = self.regs.live, self.regs.shadow
        live.values["thp"], shadow.values["thp"] = shadow.values["thp"], live.values["thp"]
        live.known["thp"], shadow.known["thp"] = shadow.known["thp"], live.known["thp"]
        snap = live.snapshot(["thp"])
        if snap is None:
            self.problems.append(f"swap taken in cycle {cycle} brings in precoder taps never written")
        self.states[number].thp_epochs.append((tx_start, snap.thp if snap else None))

    def precoder_init(self, number, cycle):
        """thp_init at the end of cycle I + 4 clears the live precoder.

        The beat with T0 + 1 = I + 4 takes taps 2 to 24 from the old set and a
        zero tap 1, and every later beat sees zero taps."""
        if not self.build.thp:
            return
        segment = self.schedule.segments[number]
        clear = cycle + sec("INIT_WRITE")
        straddle = int(np.searchsorted(segment.tx_beats, clear - 1, side="left"))
        after = int(np.searchsorted(segment.tx_beats, clear, side="left"))
        epochs = self.states[number].thp_epochs
        if straddle < after:
            old = self.regs.live.snapshot(["thp"])
            taps = None
            if old is not None:
                taps = old.thp.copy()
                taps[:, 0] = 0
            epochs.append((straddle, taps))
        epochs.append((after, np.zeros_like(self.regs.live.values["thp"])))
        self.regs.live.values["thp"][...] = 0
        self.regs.live.known["thp"][...] = True

    # reads

    def _match_reads(self):
        """Pairs every L beat with its read command and the cycle it was taken in."""
        beats = sorted(self.trace.read_data)
        resets = self.schedule.resets
        position = 0
        for taken, address, count in sorted(self.trace.reads):
            later = [r for r in resets if r > taken]
            cut = later[0] if later else NEVER
            for number in range(max(count, 1)):
                if position >= len(beats) or beats[position][0] >= cut:
                    break
                cycle, seen_address, data, response = beats[position]
                position += 1
                want = (address + number) & ((1 << sec("MM_ADDR_W")) - 1)
                if seen_address != want:
                    self.problems.append(f"read beat in cycle {cycle}: address {seen_address:x}, "
                                         f"expected {want:x} (beat {number} of the read taken in cycle {taken})")
                self.reads.append(dict(id=len(self.reads), taken=taken, cycle=cycle, address=want, data=data,
                                       response=response))
        if position < len(beats):
            self.problems.append(f"read beat in cycle {beats[position][0]} answers no read command")

    def _watches(self, number, segment, stop):
        watches = {}
        for read in self.reads:
            if not segment.start <= read["taken"] <= stop or compared_mask(read["address"]) is None:
                continue
            if self.trace.draining(read["taken"]):
                continue
            for cycle in range(read["taken"], min(read["cycle"], stop) + 1):
                watches.setdefault(cycle, []).append(read)
        return watches

    # datapath side

    def _irregular(self, number):
        """Beats off the cadence as (i, c): i the first sample beat from the fault, c its first cycle.

        For a gap c is the first cycle without the beat that was due, and for
        a beat off the cadence it is the cycle of that beat."""
        segment = self.schedule.segments[number]
        state = self.states[number]
        beats = segment.beats.tolist()
        rates = self._rates(state, segment.beats)
        faults = []
        for i in range(1, len(beats)):
            if beats[i] - beats[i - 1] != 1 + rates[i]:
                faults.append((i, min(beats[i], beats[i - 1] + 1 + rates[i])))
        for cycle, (sv, _, tv, _) in self.inputs.items():
            if segment.start <= cycle < segment.stop and sv != tv:
                faults.append((segment.first_beat_from(cycle), cycle))
        return faults

    def _cadence(self, faults):
        """Undefined decision ranges caused by beats off the cadence."""
        pre = self.build.ffe_pre
        return [(i - pre - LAT_CYCLES - 1, i + self.build.flush, i - LAT_CYCLES - 1, i + self.build.flush + pre)
                for i, _ in faults]

    def _misaligned(self, number, faults):
        """Decision cycles [first, stop), sorted and disjoint, whose updates a fault off the cadence leaves undefined.

        The window runs from the fault's first cycle until the cadence has
        been regular for SEC_FLUSH symbols after it, whatever the residual
        or decision the update takes."""
        segment = self.schedule.segments[number]
        merged = []
        for first, stop in sorted((cycle, segment.beat_cycle(i + self.build.flush)) for i, cycle in faults):
            if merged and first <= merged[-1][1]:
                merged[-1] = (merged[-1][0], max(merged[-1][1], stop))
            else:
                merged.append((first, stop))
        return merged

    @staticmethod
    def _rates(state, cycles):
        """CTRL.RATE of the datapath settings in force at each cycle."""
        config_cycles = [c for c, _ in state.config]
        which = np.searchsorted(config_cycles, cycles, side="right") - 1
        return [state.config[i][1][6] for i in which.tolist()]

    def _per_beat(self, number, cycles):
        state = self.states[number]
        config_cycles = [c for c, _ in state.config]
        which = np.searchsorted(config_cycles, cycles, side="right") - 1
        rows = [state.config[i][1] for i in which]
        return rows

    def _segment_data(self, number, segment, stop, capture_ends):
        build = self.build
        state = self.states[number]
        count = len(segment.beats)
        samples, symbols = [], []
        for cycle in segment.beats.tolist():
            _, sample, _, symbol = self.inputs[cycle]
            samples.append(unpack(sample, SAMPLE_W, PAIRS))
            symbols.append(unpack(symbol, SYM_IDX_W, PAIRS, signed=False))
        x = np.array(samples, dtype=np.int64).reshape(count, PAIRS)
        txsym = np.array(symbols, dtype=np.int64).reshape(count, PAIRS)
        rows = self._per_beat(number, segment.beats)

        def column(position, shape):
            return np.array([r[position] for r in rows], dtype=np.int64).reshape(shape)

        decisions = max(count - build.ffe_pre, 0)
        undefined = np.zeros(decisions, dtype=bool)
        residual_bad = np.zeros(count, dtype=bool)
        faults = self._irregular(number)
        for first, last, residual_first, residual_last in state.undefined + self._cadence(faults):
            undefined[max(first, 0):max(last, 0)] = True
            residual_bad[max(residual_first, 0):max(residual_last, 0)] = True
        design_index = [[0] * PAIRS for _ in range(decisions)]
        design_soft = [[0] * PAIRS for _ in range(decisions)]
        present = [False] * decisions
        half = 1 << (SOFT_W - 1)
        for n, cycle in enumerate((segment.beats[build.ffe_pre:] + LAT_CYCLES).tolist()):
            seen = self.trace.decisions.get(cycle)
            if seen is not None and cycle < segment.stop:
                pairs = unpack(seen, DEC_W, PAIRS, signed=False)
                design_index[n] = [pair >> SOFT_W & 0xF for pair in pairs]
                # sign_extend(pair & 0xFFFF, SOFT_W) on plain ints
                design_soft[n] = [(((pair & 0xFFFF) + half) & ((1 << SOFT_W) - 1)) - half for pair in pairs]
                present[n] = True
        design_index = np.array(design_index, dtype=np.int64).reshape(decisions, PAIRS)
        design_soft = np.array(design_soft, dtype=np.int64).reshape(decisions, PAIRS)
        present = np.array(present, dtype=bool)
        return SegmentData(
            number=number, start=segment.start, stop=stop, beats=segment.beats, x=x, txsym=txsym,
            offset=column(0, (count, PAIRS)), gain=column(1, (count, PAIRS)), bulk=column(2, (count, PAIRS)),
            align=column(3, (count, PAIRS)),
            ctrl_quiet=self._quiet_from_trace(state, segment.beats, np.array([r[4] for r in rows], dtype=bool)),
            clip_level=column(5, (count,)), undefined=undefined, residual_bad=residual_bad,
            misaligned=self._misaligned(number, faults),
            design_index=design_index, design_soft=design_soft, design_present=present,
            flush_from=self.flush_from, writes=self.segment_writes[number],
            watches=self._watches(number, segment, stop), capture_ends=capture_ends)

    def expected(self):
        """Expected decision and line-driver beats, each as {cycle: (word, checked, detail)}."""
        build = self.build
        decisions = {}
        txdac = {}
        self.summary = dict(decisions=0, checked=0, txdac=0, txdac_checked=0)
        diag_ends = [packet[-1][0] for packet in self.trace.packets() if packet[-1][3]]
        for number, segment in enumerate(self.schedule.segments):
            state = self.states[number]
            if not state.config:
                state.config.append((segment.start, datapath_config(self.regs)))
            stop = int(min(segment.stop - 1, self.trace.end))
            self.regs.reset()
            self.irq_point(segment.start - 1, 0)
            thp = self.regs.live.snapshot(["thp"]) if build.thp else None
            state.thp_epochs = [(0, thp.thp if thp else None)]
            ends = [c for c in diag_ends if segment.start <= c < segment.stop]
            data = self._segment_data(number, segment, stop, ends)
            engine = SegmentEngine(self, data)
            engine.run_cycles()
            self.engines.append(engine)
            if engine.swap is not None and segment.stop != NEVER and segment.stop <= self.trace.end:
                # a swap cut short by reset leaves both banks mixed
                names = list(engine.swap["new"])
                self.live.forget(names)
                self.regs.shadow.forget(names)
                if build.thp:
                    self.regs.live.forget(["thp"])
                    self.regs.shadow.forget(["thp"])
            self.timeline += [(c, s) for c, s in engine.timeline if c <= self.trace.end]
            self.retrain += [c for c in engine.retrain if c <= self.trace.end]
            self.acq_retries += [c for c in engine.retry_cycles if c <= self.trace.end]
            self.phases += [(c, code) for c, code in engine.phases if c <= self.trace.end]
            self.packets += engine.packets()
            self.captures += engine.captures
            for key, values in engine.samples.items():
                self.samples.setdefault(key, set()).update(values)
            self._open_events(number, segment, engine)

            cycles = segment.decision_cycles(build.ffe_pre, self.trace.end).tolist()
            undefined, known = data.undefined.tolist(), engine.known.tolist()
            index, soft, y, z = engine.index.tolist(), engine.soft.tolist(), engine.y.tolist(), engine.z.tolist()
            for n, cycle in enumerate(cycles):
                checked = n >= self.flush_from and not undefined[n] and known[n]
                word = decision_word(index[n], soft[n])
                detail = dict(segment=number, decision=n, y=y[n], z=z[n])
                decisions[cycle] = (word, checked, detail)
                self.summary["decisions"] += 1
                self.summary["checked"] += checked
            for cycle in segment.lead_cycles(build.ffe_pre, self.trace.end):
                decisions[int(cycle)] = (0, False, dict(segment=number, decision=None))
                self.summary["decisions"] += 1
            tx_cycles = segment.txdac_cycles(self.trace.end)
            txdac.update(self._txdac(number, segment, state, tx_cycles, engine))
        return decisions, txdac

    def _open_events(self, number, segment, engine):
        """Status causes the run raised whose cycle the specification leaves open."""
        clip_lsb = sec("IRQ_CLIP_LSB")
        if len(engine.raw_clips):
            for p in range(PAIRS):
                if engine.raw_clips[:, p].any():
                    self.open_events |= 1 << (clip_lsb + p)
            if engine.trim_overflow.any():
                self.open_events |= 1 << sec("IRQ_OVF_INGRESS")
        for name in engine.overflows:
            self.open_events |= 1 << sec("IRQ_" + name)
        # The engine raises no loop event once a decision the loop took is
        # unknown to it (a THP slave over a rate change), so the bits are left open
        if any(code is None for _, code in engine.phases):
            self.loop_open = 1 << sec("IRQ_LOCK_LOST") | 1 << sec("IRQ_OVF_TIMING")
            self.open_events |= self.loop_open
        state = self.states[number]
        beats = segment.beats.tolist()
        rates = self._rates(state, segment.beats)
        for i in range(1, len(beats)):
            if rates[i] and beats[i] - beats[i - 1] == 1:
                self.open_events |= 1 << sec("IRQ_CADENCE")
        for cycle, (sv, _, tv, _) in self.inputs.items():
            if segment.start <= cycle < segment.stop and sv != tv:
                self.open_events |= 1 << sec("IRQ_CADENCE")

    def _txdac(self, number, segment, state, cycles, engine):
        build = self.build
        count = len(segment.tx_beats)
        txsym = np.array([unpack(self.inputs[cycle][3], SYM_IDX_W, PAIRS, signed=False)
                          for cycle in segment.tx_beats.tolist()], dtype=np.int64).reshape(count, PAIRS)
        rows = self._per_beat(number, segment.tx_beats) if count else []
        quiet = self._quiet_from_trace(state, segment.tx_beats, np.array([r[4] for r in rows], dtype=bool))
        timeline = engine.timeline
        changes = [c for c, _ in timeline]
        for m, cycle in enumerate(segment.tx_beats):
            position = bisect.bisect_right(changes, int(cycle)) - 1
            if position >= 0 and timeline[position][1] == QUIET:
                quiet[m] = True
        levels = TransmitHistory.levels(txsym, quiet) if count else np.zeros((0, PAIRS), dtype=np.int64)
        if build.thp:
            forced = np.zeros((count, PAIRS), dtype=np.int64)
            mask = np.zeros(count, dtype=bool)
            for m, cycle in enumerate(cycles):
                seen = self.trace.txdac.get(int(cycle))
                if seen is not None:
                    forced[m] = unpack(seen, TXDAC_W, PAIRS)
                    mask[m] = True
            values, known = TransmitHistory.precode(levels, quiet, state.thp_epochs, forced, mask)
        else:
            values = levels << sec("TXDAC_FRAC")
            known = np.ones(count, dtype=bool)
        expected = {}
        pair_values, known = values.tolist(), known.tolist()
        for m, cycle in enumerate(cycles.tolist()):
            expected[cycle] = (txdac_word(pair_values[m]), known[m], dict(segment=number, beat=m))
            self.summary["txdac"] += 1
            self.summary["txdac_checked"] += bool(known[m])
        return expected


def describe_decision(word):
    parts = []
    for p in range(PAIRS):
        pair = word >> (DEC_W * p)
        index = pair >> SOFT_W & 0xF
        soft = int(sign_extend(pair & 0xFFFF, SOFT_W))
        parts.append(f"p{p} idx {index:x} soft {soft / 256:+.4f} ({pair & 0xFFFF:04x})")
    return ", ".join(parts)


def compare(kind, expected, seen):
    """First differences between expected and seen beats: one for cycles, one for values."""
    problems = []
    missing = sorted(set(expected) - set(seen))
    extra = sorted(set(seen) - set(expected))
    if missing or extra:
        first_missing = missing[0] if missing else NEVER
        first_extra = extra[0] if extra else NEVER
        counts = f"{len(missing)} missing and {len(extra)} unexpected in all"
        if first_missing < first_extra:
            detail = expected[first_missing][2]
            problems.append(f"{kind}: missing beat at cycle {first_missing} ({detail_text(detail)}), {counts}")
        else:
            problems.append(f"{kind}: unexpected beat at cycle {first_extra}, {counts}")
    wrong = [c for c in sorted(expected) if expected[c][1] and c in seen and seen[c] != expected[c][0]]
    if wrong:
        cycle = wrong[0]
        word, _, detail = expected[cycle]
        if kind == "decision":
            problems.append(
                f"decision {detail['decision']} (segment {detail['segment']}) at cycle {cycle}, "
                f"{len(wrong)} values wrong in all:\n"
                f"  expected {word:020x}: {describe_decision(word)}\n"
                f"  seen     {seen[cycle]:020x}: {describe_decision(seen[cycle])}\n"
                f"  model y {detail['y']} z {detail['z']}")
        else:
            problems.append(
                f"txdac beat {detail['beat']} (segment {detail['segment']}) at cycle {cycle}, "
                f"{len(wrong)} values wrong in all: expected {word:010x} {unpack(word, TXDAC_W, PAIRS)}, "
                f"seen {seen[cycle]:010x} {unpack(seen[cycle], TXDAC_W, PAIRS)}")
    return problems


def compare_irq(run, trace):
    """'irq: ...' on a difference, otherwise a note of what was compared."""
    # A trace without Q records had irq low throughout, so it is compared too
    expected = run.expected_irq(run.open_events)
    if expected is None:
        return "irq not compared (an enabled cause has open timing)"
    seen = []
    level_now = 0
    first_reset = min(trace.resets, default=None)
    for cycle, value in sorted(trace.irq):
        if cycle == first_reset:
            continue
        if value not in (0, 1):
            return f"irq: level {value} in cycle {cycle}"
        if value != level_now:
            seen.append((cycle, value))
            level_now = value
    for index in range(max(len(expected), len(seen))):
        want = expected[index] if index < len(expected) else None
        got = seen[index] if index < len(seen) else None
        if want is None or got is None or got[1] != want[1] or not want[0] <= got[0] <= want[0] + want[2]:
            text = f"{want[1]} in cycle {want[0]}" + (f" to {want[0] + want[2]}" if want and want[2] else "") \
                if want else "no change"
            return f"irq: change {index} expected {text}, seen " + (f"{got[1]} in cycle {got[0]}" if got else "none")
    return f"irq compared ({len(expected)} changes)"


def detail_text(detail):
    return ", ".join(f"{k} {v}" for k, v in detail.items() if k in ("segment", "decision", "beat"))


def compare_states(run, trace):
    """train_state and retrain_req against the sequencer model."""
    if not trace.states:
        return [], "train_state not traced"
    expected = run.timeline
    seen = trace.states
    problems = []
    for index in range(max(len(expected), len(seen))):
        want = expected[index] if index < len(expected) else None
        got = seen[index] if index < len(seen) else None
        if want != got:
            text = lambda item: f"{STATE_NAMES.get(item[1], item[1])} in cycle {item[0]}" if item else "nothing"
            problems.append(f"train_state: change {index} expected {text(want)}, seen {text(got)}")
            break
    # retrain_req is registered, so the first reset cycle shows its power-up value
    first_reset = min(trace.resets, default=-1)
    expected_retrain = [c for c in run.retrain if c > first_reset]
    seen_retrain = [c for c in trace.retrain if c > first_reset]
    if expected_retrain != seen_retrain:
        extra = sorted(set(seen_retrain) - set(expected_retrain))
        missing = sorted(set(expected_retrain) - set(seen_retrain))
        problems.append(f"retrain_req: expected high in cycles {expected_retrain[:6]}, seen {seen_retrain[:6]} "
                        f"({len(missing)} missing, {len(extra)} unexpected)")
    return problems, f"train_state compared ({len(expected)} changes, {len(expected_retrain)} retrain requests)"


def compare_phases(run, trace):
    """phase_code changes against the timing loop, up to the first code the model cannot follow."""
    if not trace.phases:
        return [], "phase_code not traced"
    unknown = next((c for c, code in run.phases if code is None), NEVER)
    expected = [(c, code) for c, code in run.phases if c < unknown]
    seen = [(c, code) for c, code in trace.phases if c < unknown]
    for index in range(max(len(expected), len(seen))):
        want = expected[index] if index < len(expected) else None
        got = seen[index] if index < len(seen) else None
        if want != got:
            text = lambda item: f"{item[1]} in cycle {item[0]}" if item else "nothing"
            return [f"phase_code: change {index} expected {text(want)}, seen {text(got)}"], "phase_code compared"
    note = f"phase_code compared ({len(expected)} changes)"
    if unknown != NEVER:
        note += f" up to cycle {unknown}"
    return [], note


def compare_reads(run):
    """Read beats against the model's values over the checker's allowance."""
    problems = []
    compared = 0
    open_words = 0
    scratch = RegisterFile(run.build)
    for read in run.reads:
        address = read["address"]
        if run.trace.draining(read["taken"]):
            continue
        response = scratch.read(address)[1]
        if read["response"] != response:
            problems.append(f"read of {address:x} in cycle {read['cycle']}: response {read['response']}, "
                            f"expected {response}")
            continue
        mask = compared_mask(address)
        if mask is None or response != OKAY:
            continue
        if address == sec("REG_IRQ_STATUS"):
            mask = (mask & ~run.loop_open) | (IRQ_DATAPATH & ~run.open_events)
        values = run.samples.get(read["id"])
        if not values or None in values:
            open_words += 1
            continue
        compared += 1
        if read["data"] & mask not in {v & mask for v in values}:
            shown = ", ".join(f"{v & mask:08x}" for v in sorted(values)[:4])
            problems.append(f"read of {address:x} taken in cycle {read['taken']}, returned in cycle {read['cycle']}: "
                            f"{read['data'] & mask:08x}, model held {shown}")
    note = f"{len(run.reads)} read beats, {compared} values compared"
    if open_words:
        note += f", {open_words} open"
    return problems[:5], note


# a write command taken this many cycles before the end of its segment must have been answered
ANSWER_MARGIN = 2048


def expected_write_response(run, trace, cycle, beats):
    """SLAVEERROR if any beat is refused, OKAY otherwise, or None where the model leaves it open."""
    drain = trace.drain_start(cycle)
    if drain is not None and drain < cycle:
        return SLVERR
    results = [run.write_results.get(trace.writes[i][0]) for i in beats]
    if drain is not None or None in results:
        return None
    return SLVERR if SLVERR in results else OKAY


def compare_write_responses(run, trace):
    """Write responses, in command order within each reset segment, against the model."""
    if "WRITE_RESPONSES" not in trace.params:
        return [], "write responses not traced"
    try:
        groups = trace.write_groups()
    except TraceError as error:
        return [f"write responses: {error}"], "write responses not compared"
    bounds = sorted(trace.resets) + [NEVER]
    problems = []
    compared = 0
    for first, stop in zip(bounds, bounds[1:]):
        commands = [g for g in groups if first < g[0] < stop]
        answers = [a for a in trace.write_answers if first < a[0] < stop]
        if len(answers) > len(commands):
            problems.append(f"write response in cycle {answers[len(commands)][0]} answers no write command")
        end = min(stop, trace.end)
        for number, (cycle, count, beats) in enumerate(commands):
            if number >= len(answers):
                if cycle + ANSWER_MARGIN < end and trace.drain_start(cycle) is None and len(beats) == count:
                    problems.append(f"write command taken in cycle {cycle} never answered")
                break
            seen = answers[number][1]
            want = expected_write_response(run, trace, cycle, beats)
            if want is None:
                continue
            compared += 1
            if seen != want:
                where = trace.writes[beats[0]]
                problems.append(f"write response in cycle {answers[number][0]} to the write of {where[1]:x} "
                                f"(data {where[2]:x}, {count} beats) taken in cycle {cycle}: {seen}, expected {want}")
    return problems[:5], f"{len(trace.write_answers)} write responses, {compared} compared"


# a snapshot whose last group read lies this many cycles before the end must have been sent
PACKET_MARGIN = 4096


def packet_text(symbols):
    """One 128-bit beat from the smallest allowed value of each symbol, dashes for an undefined word."""
    return "".join("-" * 8 if choices is ANY_WORD else f"{min(choices):08x}" for choices in symbols)


def first_packet_difference(want, got):
    """Number of the first beat that differs, or None."""
    for number in range(max(len(want), len(got))):
        if number >= len(want) or number >= len(got):
            return number
        symbols, sop, eop, empty = want[number]
        data, seen_sop, seen_eop, seen_empty = got[number]
        fields = [data >> (32 * (3 - s)) & 0xFFFFFFFF for s in range(4)]
        if (sop, eop, empty) != (seen_sop, seen_eop, seen_empty) or \
                any(value not in choices for value, choices in zip(fields, symbols)):
            return number
    return None


def compare_packets(run, trace):
    seen = trace.packets()
    model = run.packets
    if not seen and not model:
        return [], "no diagnostics packets"
    problems = []
    compared = 0
    for index in range(max(len(seen), len(model))):
        if index >= len(model):
            problems.append(f"diagnostics packet {index} in cycle {seen[index][0][0]} without a capture")
            break
        if index >= len(seen):
            break
        want = model[index]
        got = [(data, sop, eop, empty) for _, data, sop, eop, empty in seen[index]]
        if want is None:
            continue
        compared += 1
        number = first_packet_difference(want, got)
        if number is not None:
            a = want[number] if number < len(want) else None
            b = got[number] if number < len(got) else None
            expected = f"{packet_text(a[0])} sop {a[1]} eop {a[2]} empty {a[3]}" if a else "none"
            shown = f"{b[0]:032x} sop {b[1]} eop {b[2]} empty {b[3]}" if b else "none"
            problems.append(f"diagnostics packet {index} beat {number}: expected {expected}, seen {shown}")
            break
    opened = sum(1 for p in model if p is None)
    open_words = sum(1 for p in model if p is not None for beat in p for choices in beat[0] if choices is ANY_WORD)
    note = f"{len(seen)} diagnostics packets, {compared} compared"
    if opened:
        note += f", {opened} not compared (capture incomplete)"
    if open_words:
        note += f", {open_words} undefined words"
    if len(seen) < len(model):
        late = [c for c in run.captures[len(seen):] if c.last_decide + PACKET_MARGIN < run.trace.end]
        if late:
            problems.append(f"the snapshot taken in cycle {late[0].act} was never sent")
        note += f", {len(model) - len(seen)} captures not sent by the end"
    return problems, note


def check(trace, build, flush_from=None, out=sys.stdout, watch=None):
    if flush_from is None and "FLUSH_FROM" in trace.params:
        flush_from = trace.params["FLUSH_FROM"]
    run = Run(trace, build, flush_from, watch)
    run.replay()
    decisions, txdac = run.expected()
    # a refused rate change leaves the datapath at its old rate, so replay once more without it
    while run.refused != run.refused_before:
        run = Run(trace, build, flush_from, watch, run.refused)
        run.replay()
        decisions, txdac = run.expected()
    # The first reset cycle still shows what the output registers held before the trace
    first_reset = min(trace.resets, default=None)
    seen_decisions = {c: w for c, w in trace.decisions.items() if c != first_reset}
    seen_txdac = {c: w for c, w in trace.txdac.items() if c != first_reset}
    problems = compare("decision", decisions, seen_decisions) + compare("txdac", txdac, seen_txdac)
    problems += run.problems
    irq_note = compare_irq(run, trace)
    if irq_note.startswith("irq:"):
        problems.append(irq_note)
    state_problems, state_note = compare_states(run, trace)
    read_problems, read_note = compare_reads(run)
    packet_problems, packet_note = compare_packets(run, trace)
    phase_problems, phase_note = compare_phases(run, trace)
    response_problems, response_note = compare_write_responses(run, trace)
    problems += state_problems + read_problems + packet_problems + phase_problems + response_problems
    summary = run.summary
    if summary["decisions"] == 0 and summary["txdac"] == 0:
        problems.append("no output beat expected: nothing was checked")
    elif summary["decisions"] > run.flush_from and summary["checked"] == 0:
        problems.append("decisions past the flush exist but none could be predicted (no complete set swapped in)")
    for problem in problems:
        print(f"MISMATCH {problem}", file=out)
    print(f"{summary['decisions']} decision beats, {summary['checked']} values checked; "
          f"{summary['txdac']} txdac beats, {summary['txdac_checked']} values checked; "
          f"{len(run.swaps)} swaps; {irq_note}; {state_note}; {phase_note}; {read_note}; {response_note}; "
          f"{packet_note}", file=out)
    if run.acq_retries:
        shown = ", ".join(str(c) for c in run.acq_retries[:16])
        print(f"{len(run.acq_retries)} acquisition retries, in cycles {shown}"
              f"{' and more' if len(run.acq_retries) > 16 else ''}", file=out)
    if watch is not None:
        watch.report(run, out)
    return not problems, run


def build_from(trace, args):
    values = {}
    for name, attr in TRACE_PARAMS.items():
        if name in trace.params:
            values[attr] = trace.params[name]
        option = getattr(args, attr, None)
        if option is not None:
            values[attr] = option
    return Build().with_params(**values)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check a Senecio-EC run trace against the reference model.")
    parser.add_argument("trace")
    for name, attr in TRACE_PARAMS.items():
        parser.add_argument("--" + attr.replace("_", "-"), dest=attr, type=int, default=None,
                            help=f"override P {name} (decimal)")
    parser.add_argument("--flush-from", type=int, default=None, help="first decision whose value is compared")
    parser.add_argument("--watch", type=lambda text: int(text, 16), default=None, metavar="ADDR",
                        help="print every change of the live coefficient at this window address (hex)")
    parser.add_argument("--cycles", default=None, metavar="FIRST:LAST",
                        help="cycles over which --watch follows the coefficient (default: the whole run)")
    args = parser.parse_args(argv)
    try:
        trace = read_trace(args.trace)
        build = build_from(trace, args)
        watch = None
        if args.watch is not None:
            where = decode(build, args.watch & ((1 << sec("WIN_OFS_W")) - 1))
            if where is None or where[0] == "thp":
                raise Mismatch(f"--watch {args.watch:x} is not a receive coefficient of this build")
            first, last = (int(c) for c in args.cycles.split(":")) if args.cycles else (0, trace.end)
            watch = Watch(args.watch, where, first, last)
        passed, _ = check(trace, build, args.flush_from, watch=watch)
    except (OSError, TraceError, Mismatch) as error:
        print(f"ERROR {error}")
        return 2
    print("PASS" if passed else "FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
