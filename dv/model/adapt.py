"""Cycle-ordered model of one reset segment: datapath, adapter, INIT, swap, capture and sequencer."""

import bisect
from dataclasses import dataclass, field

import numpy as np

from . import dither, steprule
from .coef import FILTER_BY_NAME, decode
from .fixed import clip, sign_extend, unpack, wrap, wrap_int
from .params import AGGRESSORS, DEFS, PAIRS, PATHS, sec
from .schedule import NEVER, REGISTER_SLACK
from .sec_model import (Ingress, clipped, residual_one, residual_saturates, slice_modulo_one,
                        slice_modulo_saturates, slice_one, slice_saturates)
from .timing import eye_open, TimingLoop, detector
from .regs import GAIN_GEARS_LSB, REG_FFE_INIT, REG_FILT_CFG, SLVERR
from .sequencer import (ADAPTING, CLASS_INDEX, EQUALIZE, EXCHANGE, IDLE, INIT, LOOP_STATES, MSE_STATES,
                        PAM2_STATES, QUIET, STEP_ROW, STEP_STOP, CANCEL, TRACK, Controls, Sequencer, mse_code,
                        step_address)

GUARD = sec("GUARD_W")
LIVE_W = sec("LIVE_W")
LIVE_MAX = (1 << (LIVE_W - 1)) - 1
LIVE_MIN = -(1 << (LIVE_W - 1))
HOLD_RATIO_W = sec("HOLD_RATIO_W")
HOLD_DRIFT_STEP = sec("HOLD_DRIFT_STEP")
COEF_W = sec("COEF_W")
GROUPS = sec("UPDATE_GROUPS")
ALIGN_OFFSET = sec("ALIGN_OFFSET")
CHAIN_LAG = sec("FEXT_CHAIN_LAG")
REBUILT_LAG = sec("FEXT_REBUILT_LAG")
THP_FRAC = sec("THP_FRAC")
OPERAND_HALF = 1 << (THP_FRAC - 1)
FB_COEF_FRAC = sec("FB_COEF_FRAC")
THP_W = sec("THP_W")
PRECODE_UP = FB_COEF_FRAC + THP_FRAC
TABLE_TAPS = sec("DFE_TABLE_TAPS")
ERRQ_W = sec("ERRQ_W")
ERRQ_SHIFT = sec("ERRQ_SHIFT")
ERRQ_MIN, ERRQ_MAX = -(1 << (ERRQ_W - 1)), (1 << (ERRQ_W - 1)) - 1
ERR_MIN, ERR_MAX = -(1 << (sec("ERR_W") - 1)), (1 << (sec("ERR_W") - 1)) - 1
SOFT_FRAC = sec("SOFT_FRAC")
FFEQ_MAX = (1 << (sec("FFEQ_W") - 1)) - 1
FFE_SHIFT = sec("FFE_SHIFT")
FFE_HALF = 1 << (FFE_SHIFT - 1)
FFE_OUT_MIN, FFE_OUT_MAX = -(1 << (sec("FFE_OUT_W") - 1)), (1 << (sec("FFE_OUT_W") - 1)) - 1
# a build with fewer FFE taps keeps the canceller cycles of the full size
CANCEL_LEAD = sec("EF_LEAD") + sec("FFE_PRE")
FB_DECIDE = sec("FB_DECIDE")
CANCEL_DECIDE = sec("CANCEL_DECIDE")
GROUP_LAND = sec("GROUP_LAND")
INIT_WRITE = sec("INIT_WRITE")
MSE_LAND = sec("MSE_LAND")
CANCEL_MON_LAND = sec("CANCEL_MON_LAND")
CAPTURE_SETTLE = sec("CAPTURE_SETTLE")
ING_LAT = sec("ING_LAT")
RES_LAT = ING_LAT + 1
LAT_CYCLES = sec("LAT_CYCLES")
TIMING_PAIRS_READ = sec("TIMING_PAIRS_READ")
TIMING_UPDATE = sec("TIMING_UPDATE")
GAIN_GEARS_ADDRESS = sec("REG_GEAR_LEN_1")
GAIN_GEARS_W = sec("GEAR_W")
RULE_READ = sec("RULE_READ")
# a step table entry
STEP_MASK = (1 << 5) - 1
STEP_P = {"echo": sec("STEP_P_CANCEL"), "next": sec("STEP_P_CANCEL"), "fext": sec("STEP_P_FB"),
          "dfe": sec("STEP_P_FB"), "tfb": sec("STEP_P_FB"), "ffe": sec("STEP_P_FFE")}
# FEXT lags from REBUILT_LAG on take the operand o (Q7.5) in the THP build
STEP_P_OPERAND = sec("STEP_P_FEXT_THP")
# The FEXT word of the THP build is used once any entry of its update rounds, which the
# operand lags do first.
STEP_P_THP = dict(STEP_P, echo=sec("STEP_P_THP"), next=sec("STEP_P_THP"), fext=STEP_P_OPERAND)
THP_TAPS = sec("THP_TAPS")
TXDAC_LAT = sec("TXDAC_LAT")
OVERFLOW_BIT = {"echo": "OVF_CANCEL", "next": "OVF_CANCEL", "fext": "OVF_FEXT", "ffe": "OVF_FFE",
                "dfe": "OVF_SLICER", "tfb": "OVF_THP"}
RECEIVE_NAMES = ("echo", "next", "fext", "ffe", "dfe")
# PAM2 level of the training feedback regressor
TFB_LEVEL = 9

# path 3p + s: victim p and aggressor q
PATH_VICTIM = np.repeat(np.arange(PAIRS), 3)
PATH_AGGRESSOR = np.array([q for p in range(PAIRS) for q in AGGRESSORS[p]])
PATH_VICTIM_LIST = PATH_VICTIM.tolist()
PATH_AGGRESSOR_LIST = PATH_AGGRESSOR.tolist()
ECHO_VICTIM = list(range(PAIRS))
ECHO_AGGRESSOR = np.arange(PAIRS)

# Landings of one cycle apply in this order, so that a hold overrides an
# update. The INIT writes follow both.
UPDATE, HOLD = 0, 2
# a hold that keeps the live value reads it before any landing of its cycle
KEEP_READ = -1
REG_ACQ_TRY = sec("REG_ACQ_TRY")
IRQ_BITS = {name[8:]: value for name, value in DEFS.items() if name.startswith("SEC_IRQ_")}
REG_FFE_HOLD = sec("REG_FFE_HOLD")
REG_CLIP_CFG = sec("REG_CLIP_CFG")
REG_MSE_CFG = sec("REG_MSE_CFG")
REG_LINK = sec("REG_LINK")
REG_CMD = sec("REG_CMD")
REG_TIMING_CFG = sec("REG_TIMING_CFG")
REG_LOCK_MSE = sec("REG_LOCK_MSE")
REG_PHASE_CFG = sec("REG_PHASE_CFG")
REG_LOCK_CFG = sec("REG_LOCK_CFG")
PHASE_W = sec("PHASE_W")
ACQ_LIMIT_W = sec("ACQ_LIMIT_W")
RETRY_NAMES = {"ffe", "dfe", "tfb"}


def saturate_live(values):
    flat = values.ravel().tolist()
    if flat and (max(flat) > LIVE_MAX or min(flat) < LIVE_MIN):
        return clip(values, LIVE_MIN, LIVE_MAX), True
    return values, False


def quantize_ffe(taps, shift):
    """8-bit FFE copy of the filtered error, sat8((F + H) >>> S), from 18-bit taps."""
    half = (1 << shift) >> 1
    return clip((taps + half) >> shift, -FFEQ_MAX - 1, FFEQ_MAX)


def sign(values):
    return np.where(np.asarray(values) >= 0, 1, -1)


def training_level(unfolded):
    """b(n): +9 for an unfolded decision at or above 0, -9 below."""
    return np.where(np.asarray(unfolded) >= 0, TFB_LEVEL, -TFB_LEVEL)


class LiveBank:
    """Live coefficients with their guard bits, tap-major (taps, rows)."""

    def __init__(self, build):
        self.build = build
        self.values = {}
        self.known = {}
        for name in RECEIVE_NAMES:
            filt = FILTER_BY_NAME[name]
            shape = (filt.taps(build), filt.rows)
            self.values[name] = np.zeros(shape, dtype=np.int64)
            self.known[name] = np.zeros(shape, dtype=bool)
        if build.thp:
            shape = (FILTER_BY_NAME["tfb"].taps(build), PAIRS)
            self.values["tfb"] = np.zeros(shape, dtype=np.int64)
            self.known["tfb"] = np.zeros(shape, dtype=bool)

    def word(self, name, row, tap):
        if not self.known[name][tap, row]:
            return None
        return int(self.values[name][tap, row]) >> GUARD

    def forget(self, names):
        for name in names:
            if name in self.known:
                self.known[name][...] = False


class AnyWord:
    """A snapshot word the specification leaves undefined, which any value matches."""

    def __contains__(self, value):
        return True


ANY_WORD = AnyWord()


@dataclass
class Capture:
    act: int
    pair: int
    first: int
    count: int
    j0: int = None
    last_decide: float = NEVER
    words: dict = field(default_factory=dict)
    taps: dict = field(default_factory=dict)
    reads: list = field(default_factory=list)
    end: float = NEVER


@dataclass
class SegmentData:
    """Everything the trace fixes for one reset segment."""

    number: int
    start: int
    stop: int
    beats: np.ndarray
    x: np.ndarray
    txsym: np.ndarray
    offset: np.ndarray
    gain: np.ndarray
    bulk: np.ndarray
    align: np.ndarray
    ctrl_quiet: np.ndarray
    clip_level: np.ndarray
    undefined: np.ndarray
    residual_bad: np.ndarray
    misaligned: list
    design_index: np.ndarray
    design_soft: np.ndarray
    design_present: np.ndarray
    flush_from: int
    writes: list
    watches: dict
    capture_ends: list


class SegmentEngine:
    """Runs one segment cycle by cycle."""

    def __init__(self, run, data):
        self.run = run
        self.build = build = run.build
        self.regs = run.regs
        self.live = run.live
        self.data = data
        self.seq = Sequencer(build.flush)
        self.seq.thp = bool(build.thp)
        self.pre = build.ffe_pre
        self.start = data.start
        self.stop = data.stop
        beats = data.beats
        self.count = count = len(beats)
        self.decisions = max(count - self.pre, 0)
        self.t0 = [int(c) for c in beats]
        self.beat_at = [-1] * (self.stop - self.start + 1)
        for i, cycle in enumerate(self.t0):
            if cycle <= self.stop:
                self.beat_at[cycle - self.start] = i

        # ingress, vectorized: trimmed sample and clip flag of every aligned index
        aligned, aligned_known, _, trim_ovf = Ingress.run(data.x, data.offset, data.gain, data.clip_level, data.bulk)
        skew = data.bulk - data.bulk.min(axis=1, keepdims=True)
        source = np.arange(count)[:, None] - skew
        raw_clip = clipped(data.x, data.clip_level[:, None]) if count else np.zeros((0, PAIRS), dtype=bool)
        delayed = np.take_along_axis(raw_clip, np.maximum(source, 0), axis=0) if count else raw_clip
        self.clip_any = (delayed & (source >= 0)).any(axis=1).tolist() if count else []
        self.trimmed = aligned
        self.trimmed_known = aligned_known.all(axis=1) if count else np.zeros(0, dtype=bool)
        self.raw_clips = raw_clip
        self.trim_overflow = trim_ovf

        # per-beat and per-output arrays, each with a front pad of zeros
        taps = {name: FILTER_BY_NAME[name].taps(build) for name in RECEIVE_NAMES}
        taps["tfb"] = FILTER_BY_NAME["tfb"].taps(build)
        self.taps = taps
        # taps of each update group, as a column
        self.group_taps = {name: [np.arange(group, taps[name], GROUPS)[:, None] for group in range(GROUPS)]
                           for name in ("echo", "next")}
        self.fext_lags = [np.arange(group, taps["fext"], GROUPS) + 2 for group in range(GROUPS)]
        self.pad = pad = max(taps["echo"], taps["next"]) + 2 * (1 << sec("ALIGN_W")) + 2 * taps["ffe"] + 64
        total = count + pad + max(taps.values()) + 64
        # chain input row of output m on each pair, for a_q(m - 8 - A_p)
        self.chain_source = pad + np.arange(count)[:, None] - ALIGN_OFFSET - data.align
        self.levels = np.zeros((total, PAIRS), dtype=np.int64)
        # what the chains and the canceller regressors take: a, or the precoded v in the THP build
        self.symbols = np.zeros((total, PAIRS), dtype=np.int64) if build.thp else self.levels
        self.symbol_ok = np.ones(total, dtype=bool)
        # stays True until a symbol is unknown, so the checks over many rows can be skipped
        self.symbols_ok = True
        self.step_p = STEP_P_THP if build.thp else STEP_P
        self.quiet = np.zeros(count, dtype=bool)
        self.tx_levels = 2 * data.txsym - 15
        self.residual = np.zeros((total, PAIRS), dtype=np.int64)
        self.residual_ok = np.zeros(total, dtype=bool)
        self.ffe_step = np.zeros((total, PAIRS), dtype=np.int64)
        self.ffe_step_ok = np.ones(total, dtype=bool)
        self.echo_sum = np.zeros((total, PAIRS), dtype=np.int64)
        self.next_sum = np.zeros((total, PATHS), dtype=np.int64)
        self.replica_bad = np.zeros(total, dtype=bool)
        self.ffe_sum = np.zeros((total, PAIRS), dtype=np.int64)
        self.y_bad = np.zeros(total, dtype=bool)
        self.dfe_tail = np.zeros((total, PAIRS), dtype=np.int64)
        self.fext_tail = np.zeros((total, PAIRS), dtype=np.int64)
        self.feedback_bad = np.zeros(total, dtype=bool)
        # THP build: training feedback terms, subtracted from PAM2 decisions only
        self.training_partial = np.zeros((total, PAIRS), dtype=np.int64)
        self.training_tail = np.zeros((total, PAIRS), dtype=np.int64)
        self.training_bad = np.zeros(total, dtype=bool)
        self.partial = np.zeros((total, PAIRS), dtype=np.int64)
        self.hat = np.zeros((total, PAIRS), dtype=np.int64)
        self.hat_ok = np.ones(total, dtype=bool)
        # THP build: the partner's rebuilt sequence w (Q5.5) and the FEXT operand o (Q7.5)
        self.track = np.zeros(total, dtype=bool)
        self.rebuilt = np.zeros((total, PAIRS), dtype=np.int64)
        self.rebuilt_ok = np.ones(total, dtype=bool)
        self.rebuild_partial = np.zeros((total, PAIRS), dtype=np.int64)
        self.operand = np.zeros((total, PAIRS), dtype=np.int64)
        self.operand_ok = np.ones(total, dtype=bool)
        # FEXT updates made, as (decision, shift), for the floating-point twin
        self.fext_log = []
        # the partner set of the last TRACK decision
        self.partner_set = None
        self.error = np.zeros((total, PAIRS), dtype=np.int64)
        # errors of decisions before the first after reset count as zero
        self.error_ok = np.zeros(total, dtype=bool)
        self.error_ok[:pad] = True
        self.errq = np.zeros((total, PAIRS), dtype=np.int64)
        self.pam2 = np.zeros(total, dtype=bool)
        dec = self.decisions
        self.index = np.zeros((dec, PAIRS), dtype=np.int64)
        self.soft = np.zeros((dec, PAIRS), dtype=np.int64)
        self.y = np.zeros((dec, PAIRS), dtype=np.int64)
        self.z = np.zeros((dec, PAIRS), dtype=np.int64)
        self.known = np.zeros(dec, dtype=bool)
        self.mse_taken = np.zeros(total, dtype=bool)

        # adapter and control state
        self.landings = {}
        self.rho = dither.seeds().tolist()
        # canceller step rule: W_p, and S_p, W_p and the offsets as read for sample j
        self.weight = [0] * PAIRS
        self.rule_read = {}
        self.offset_read = {}
        # every update by the rule, with what it read, if the owner asks
        self.rule_log = getattr(run, "rule_log", None)
        self.rule_monitors = {}
        self.ffe_quant = {}
        self.clip_count = 0
        self.swap = None
        self.swaps = []
        self.captures = []
        self.capture_ends = list(data.capture_ends)
        self.commands = {}
        self.rate_writes = {}
        self.effective = {}
        self.controls = Controls(dict(self.regs.words))
        self.leak_before = self.controls.field(REG_MSE_CFG, 0, 4)
        # MSE_p as shown in the reset cycle and each cycle since, for SNR_p two cycles behind
        self.mse_shown = [None, [0] * PAIRS]
        self.cache = {}
        self.row_cache = {}
        self.known_all = {}
        self.init_at = None
        self.timeline = []
        self.gears = []
        self.init_entries = []
        self.echo_before_init = {}
        self.retrain = []
        self.events = {}
        self.overflows = {}
        self.samples = {}

        # THP build: STATUS.PRECODER_ARMED, an ARM accepted in this cycle, the previous cycle's state
        self.precoder_armed = False
        self.arm_next = False
        self.state_before = None
        # a restart into INIT decided for the end of the cycle being judged
        self.init_coming = False

        self.timing = TimingLoop()
        # a slave's acquisition retry: wanted in this cycle, and the cycle whose end clears the equalizers
        self.retry_want = False
        self.retry_saved = None
        self.retry_clear_at = None
        self.retry_cycles = []
        self.timing_events = []
        self.loop_settled = False
        self.ffe_full_landed = None
        self.settled_changes = [(self.start, False)]
        self.timing_pairs = {}
        self.timing_known = True
        self.kp_before = self.controls.field(REG_TIMING_CFG, 8, 5)
        self.phases = [(self.start, 0)]

        self.handlers = [
            (10, self._slice), (7, self._short_far), (8, self._short_mid), (9, self._short_near),
            (11, self._dfe_tail), (7 if build.thp else 6, self._fext_chain), (0, self._transmit),
            (RES_LAT, self._broadcast),
            (RES_LAT + 1, self._ffe), (FB_DECIDE, self._feedback_updates), (CANCEL_DECIDE - 2, self._take_ffe_quant),
            (CANCEL_DECIDE - RULE_READ, self._rule_inputs), (CANCEL_DECIDE - 1, self._rule_offsets),
            (CANCEL_DECIDE, self._canceller_updates), (MSE_LAND, self._divergence),
            (CANCEL_DECIDE + 2, self._capture_read), (TIMING_PAIRS_READ, self._timing_pairs),
        ]
        if build.thp:
            self.handlers.append((11, self._rebuild))

    # helpers

    def beat(self, cycle):
        offset = cycle - self.start
        if 0 <= offset < len(self.beat_at):
            return self.beat_at[offset]
        return -1

    def cycle_of(self, index):
        return self.t0[index] if 0 <= index < self.count else NEVER

    def shift(self, name, cycle_state=None):
        state = self.seq.state if cycle_state is None else cycle_state
        row = STEP_ROW.get(state)
        if row is None:
            return STEP_STOP
        gear = self.seq.gear
        word = self.controls.words.get(step_address(CLASS_INDEX[name], row, gear >> 2), 0)
        return word >> (8 * (gear & 3)) & STEP_MASK

    def pending(self, cycle):
        swap = self.swap
        return swap is not None and swap["write"] < cycle < swap["end"]

    def frozen(self, cycle):
        return bool(self.controls.ctrl("FREEZE") or self.pending(cycle) or self.run.trace.draining(cycle)
                    or self.clip_count)

    def capture_busy(self, cycle):
        return any(c.act < cycle <= c.end for c in self.captures)

    def _taps(self, name, base=None, uniform=None):
        """18-bit taps (taps, rows) and whether every one is known.

        During a receive swap tap t serves output base + t, or every tap
        serves output uniform, and takes the new set from output M on.
        """
        swap = self.swap
        if swap is None or name not in swap["new"]:
            cached = self.cache.get(name)
            if cached is None:
                cached = (self.live.values[name] >> GUARD, self._all_known(name))
                self.cache[name] = cached
            return cached
        old = (self.live.values[name] >> GUARD, self._all_known(name))
        new = swap["new"][name]
        cut = swap["switch"] - (uniform if uniform is not None else base)
        if uniform is not None:
            return new if cut <= 0 else old
        if cut <= 0:
            return new
        if cut >= old[0].shape[0]:
            return old
        return np.concatenate([old[0][:cut], new[0][cut:]]), old[1] and new[1]

    def _tap_rows(self, name, uniform=None):
        """_taps() with every tap row a list of plain ints, for the short sums of one beat."""
        swap = self.swap
        if swap is None or name not in swap["new"]:
            cached = self.row_cache.get(name)
            if cached is None:
                values, known = self._taps(name)
                cached = self.row_cache[name] = (values.tolist(), known)
            return cached
        values, known = self._taps(name, uniform=uniform)
        return values.tolist(), known

    def _dither(self, name, count, shift, mask=None):
        """Dither words of one class's updaters as they stand, advanced after this use.

        A word is used only when the shift drops bits; mask picks the updaters
        that make their update."""
        first = dither.BASE[name]
        words = self.rho[first:first + count]
        if shift > self.step_p[name]:
            for k, word in enumerate(words):
                if mask is None or mask[k]:
                    self.rho[first + k] = dither.advance_word(word)
        return words

    def _land(self, cycle, priority, action):
        self.landings.setdefault(cycle, []).append((priority, action))

    def _all_known(self, name):
        known = self.known_all.get(name)
        if known is None:
            known = self.known_all[name] = bool(self.live.known[name].all())
        return known

    def _changed(self, name, known=True):
        """The live words of a class changed, and with known their known flags as well."""
        self.cache.pop(name, None)
        self.row_cache.pop(name, None)
        if known:
            self.known_all.pop(name, None)

    def _overflow(self, name, cycle):
        bit = OVERFLOW_BIT[name]
        self.overflows.setdefault(bit, cycle)

    def _datapath_overflow(self, bit, index, known, saturates, cycle):
        """A residual, FFE output or slicer event, held off below SEC_FLUSH after reset.

        saturates is called only for a known value from the flush on. An
        unknown value leaves the bit open."""
        if index >= self.build.flush and bit not in self.overflows and (not known or saturates()):
            self.overflows[bit] = cycle

    # main loop

    def run_cycles(self):
        data = self.data
        writes = data.writes
        write_next = 0
        seq = self.seq
        last_state = None
        last_gear = None
        handlers = self.handlers
        beat_at = self.beat_at
        start = self.start
        span = len(beat_at)
        for cycle in range(self.start, self.stop + 1):
            self.filt_shift_before = self.controls.field(REG_FILT_CFG, 0, 4)
            rate_changed = self._apply_effective(cycle)
            for bit in self.events.pop(cycle, ()):
                self.run.raise_irq(bit, cycle)
            if self.swap is not None and cycle == self.swap["end"]:
                self._swap_done(cycle)
            if seq.state != last_state:
                self.timeline.append((cycle, seq.state))
                last_state = seq.state
            if seq.gear != last_gear:
                self.gears.append((cycle, seq.gear))
                last_gear = seq.gear
            if seq.retrain_next:
                self.retrain.append(cycle)
            self.mse_shown = self.mse_shown[-2:] + [seq.mse]
            for watch in data.watches.get(cycle, ()):
                self._sample(watch, cycle)

            # A CMD beat is judged against a restart decided late in its cycle,
            # so it waits for the datapath of the cycle.
            commands = []
            while write_next < len(writes) and writes[write_next][0] == cycle:
                if writes[write_next][1] == REG_CMD:
                    commands.append(writes[write_next])
                else:
                    self._write(cycle, writes[write_next])
                write_next += 1

            for offset, handler in handlers:
                position = cycle - offset - start
                if 0 <= position < span:
                    index = beat_at[position]
                    if index >= 0:
                        handler(index, cycle)

            if commands:
                seq.armed = self.precoder_armed and bool(self.controls.field(REG_LINK, 0, 1))
                self.init_coming = seq.init_coming(self.controls, self.beat(cycle) >= 0, self.timing.lock,
                                                   self.commands.get(cycle) == "HALT", self.pending(cycle),
                                                   rate_changed)
                for write in commands:
                    self._write(cycle, write)
                self.init_coming = False

            self._end_of_cycle(cycle, rate_changed)

            # A rate change is judged last, against a SWAP judged beside it and
            # the armed swap that TRACK entry starts at the end of the cycle.
            for write in self.rate_writes.pop(cycle, ()):
                if self.pending(cycle) or self.pending(cycle + 1):
                    self.run.write_results[write[0]] = SLVERR
                    self.run.refused.add(write[0])
                else:
                    self._write(write[0], write, judged=True)
        self._close()

    def _apply_effective(self, cycle):
        rate_before = self.controls.ctrl("RATE")
        for address, word in self.effective.pop(cycle, ()):
            self.controls.words[address] = word
        return self.controls.ctrl("RATE") != rate_before

    def _end_of_cycle(self, cycle, rate_changed):
        seq = self.seq
        watch = self.run.watch
        tracing = watch is not None and watch.first <= cycle <= watch.last
        before = self._watched() if tracing else None
        # main tap as it stands in this cycle, for the drift of the held first precursor
        main_tap = self.live.values["ffe"][self.pre] >> GUARD if self.controls.field(REG_FFE_HOLD, 29, 1) else None

        def note(cause):
            nonlocal before
            if tracing and self._watched() != before:
                before = self._watched()
                watch.changes.append((cycle, cause, before, seq.state, seq.gear, self.frozen(cycle)))

        # landings at the end of this cycle, in precedence order; the clear after a retry drops
        # the FFE, DFE and training feedback updates that land with it
        landing = self.landings.pop(cycle, ())
        if self.retry_clear_at == cycle:
            landing = [item for item in landing if not set(getattr(item[1], "names", ())) & RETRY_NAMES]
        for _, action in sorted(landing, key=lambda item: item[0]):
            action()
            note(getattr(action, "label", "hold"))
        if seq.state == INIT:
            self.weight = [0] * PAIRS
        if self.init_at is not None:
            self._init_writes(cycle)
            note(f"INIT write of the INIT entered in cycle {self.init_entries[-1]}")
        if self.retry_clear_at == cycle:
            self._clear_receive()
            self.retry_clear_at = None
            note(f"equalizer clear of the retry in cycle {cycle - 1}")
        source = self.controls.field(REG_FFE_HOLD, 30, 1)
        if seq.state in LOOP_STATES and not self.controls.ctrl("MASTER") and \
                self.controls.field(REG_FFE_HOLD, 31, 1) and (not source or self.loop_settled):
            if source:
                kept = {}
                drift = None
                if self.controls.field(REG_FFE_HOLD, 29, 1) and self.timing.lock:
                    ratio = sign_extend(self.controls.field(REG_FFE_HOLD, 18, HOLD_RATIO_W), HOLD_RATIO_W)
                    drift = (cycle + 1, main_tap * int(ratio))
                self._land(cycle + 1, KEEP_READ, lambda: kept.update(value=self._hold_read()))
                self._land(cycle + 1, HOLD, lambda: self._hold(kept["value"], drift))
            else:
                self._land(cycle + 1, HOLD, self._hold)
        if self.swap is not None and cycle + 1 == self.swap["end"]:
            self._swap_commit()
            note("swap exchange")

        # clip hold count, loaded on sample beats only
        index = self.beat(cycle - ING_LAT)
        if index >= 0:
            if self.clip_any[index]:
                self.clip_count = self.controls.field(REG_CLIP_CFG, 16, 16)
            elif self.clip_count:
                self.clip_count -= 1

        command = self.commands.pop(cycle, None)
        halt = command == "HALT"
        start = command == "START"
        if command == "CAPTURE":
            self._capture_start(cycle)
        index = self.beat(cycle)
        seq.count_unlocked(self.controls, index >= 0, self.timing.lock)
        self._timing_step(cycle)
        leak_shift = self.leak_before
        self.leak_before = self.controls.field(REG_MSE_CFG, 0, 4)
        state = seq.state
        seq.armed = self.precoder_armed and bool(self.controls.field(REG_LINK, 0, 1))
        events = seq.advance(cycle, index >= 0, self.controls, halt, start, self.pending(cycle), rate_changed,
                             leak_shift)
        self._timing_finish(cycle, state)
        for name, when in events:
            self.events.setdefault(when, []).append(IRQ_BITS[name])
        self._link_end_of_cycle(cycle, state)
        if seq.init_entry is not None:
            self.init_at = seq.init_entry
            self.init_entries.append(seq.init_entry)
            self.run.precoder_init(self.data.number, seq.init_entry)

    # exchange and the armed precoder swap (THP build)

    def _link_end_of_cycle(self, cycle, state):
        """PRECODER_ARMED and LINK.PARTNER_ARMED at the end of a cycle that showed state."""
        self.state_before = state
        if state in (INIT, IDLE):
            self.precoder_armed = False
        if state == INIT:
            # a LINK write that takes effect in an INIT cycle is lost as well
            self.controls.words[REG_LINK] = self.controls.words.get(REG_LINK, 0) & ~1
            self.regs.words[REG_LINK] &= ~1
        if self.seq.exchange_pass:
            self.precoder_armed = False
            self._armed_swap_start(cycle)
        # An ARM judged while the exchange passes finds the set already
        # armed, and the swap's start clears the arm whatever it says
        if self.arm_next:
            self.precoder_armed = not self.seq.exchange_pass
            self.arm_next = False

    def _armed_swap_start(self, cycle):
        """The armed swap starts at S = L + 1, the first beat of TRACK, with cycle = T0(L)."""
        run = self.run
        number = self.data.number
        segment = run.schedule.segments[number]
        tx_start = int(np.searchsorted(segment.tx_beats, cycle + 1, side="left"))
        end = NEVER
        if tx_start < len(segment.tx_beats):
            end = int(segment.tx_beats[tx_start]) + TXDAC_LAT
        run.precoder_swap(number, cycle, tx_start)
        self.swap = dict(write=cycle, switch=NEVER, end=end, new={}, precoder=True, shadow_known={})
        run.swaps.append(dict(segment=number, write=cycle, swap_class=sec("SWAP_TX"), i0=None, start=tx_start,
                              switch=None, end=end))

    # timing loop

    def _timing_pairs(self, b, cycle):
        self.timing_pairs[b] = self.controls.field(REG_TIMING_CFG, 0, 4)

    def _decision_beat(self, b):
        """Levels, softs and detector weights w of the m_decision beat that follows sample beat b, or None.

        w is the decision itself, or the unfolded decision in the THP build."""
        n = b - self.pre
        if n < 0 or n >= self.decisions:
            return None
        data = self.data
        if data.design_present[n]:
            indices, softs = data.design_index[n], data.design_soft[n]
        elif self.known[n]:
            indices, softs = self.index[n], self.soft[n]
        else:
            return None
        levels = [2 * index - 15 for index in indices.tolist()]
        if not self.build.thp:
            return levels, softs.tolist(), levels
        if not self.hat_ok[self.pad + n]:
            return None
        return levels, softs.tolist(), self.hat[self.pad + n].tolist()

    def _hold_live(self):
        """FFE_HOLD.ENABLE and SOURCE set: the first precursor hold waits for the loop to settle."""
        return bool(self.controls.field(REG_FFE_HOLD, 31, 1) and self.controls.field(REG_FFE_HOLD, 30, 1))

    def _timing_step(self, cycle):
        controls = self.controls
        master = controls.ctrl("MASTER")
        running = not master and self.seq.state in LOOP_STATES
        z = None
        present = False
        open_eye = True
        b = self.beat(cycle - TIMING_UPDATE)
        pairs = self.timing_pairs.pop(b, 0)
        if running and b >= 0:
            now, before = self._decision_beat(b), self._decision_beat(b - 1)
            if now is None or before is None:
                self.timing_known = False
            else:
                present = True
                z = detector(pairs, now[1], now[0], now[2], before[1], before[0], before[2],
                             self.seq.state in PAM2_STATES)
                open_eye = eye_open(pairs, now[1], now[0], before[1], before[0])
                # in EQUALIZE a decision sliced on PAM16, before the state changed, has a closed eye,
                # and so has every decision of the gain gears
                if self.seq.state == EQUALIZE and not self.pam2[self.pad + b - self.pre] or self._gain_gear():
                    z = None
                    open_eye = False
        # Q: MSE_p as shown in this cycle below LOCK_MSE on every pair selected now; the loop reads it
        # only while it runs
        selected = controls.field(REG_TIMING_CFG, 0, 4)
        threshold = controls.field(REG_LOCK_MSE, 0, 24)
        quiet = running and all(mse_code(self.seq.mse[p]) < threshold for p in range(PAIRS) if selected >> p & 1)
        attempt = running and self.seq.state == EQUALIZE
        self.retry_want = self.timing.retry_wanted(attempt, controls.field(REG_ACQ_TRY, 0, ACQ_LIMIT_W))
        self.retry_saved = self.timing.accumulator, self.timing.move
        if self.seq.state == INIT:
            self.timing.retries = 0
        moved = self.seq.state in (INIT, IDLE) and (self.state_before == EQUALIZE or self.seq.lock_ended)
        lost, saturated = self.timing.end_of_cycle(
            running, master, controls.field(REG_PHASE_CFG, 0, PHASE_W),
            controls.field(REG_LOCK_CFG, 0, 16), z, self.kp_before, controls.field(REG_TIMING_CFG, 16, 5),
            present, open_eye, self.seq.state == EQUALIZE and self._hold_live(), quiet, moved, attempt, b >= 0)
        self.kp_before = controls.field(REG_TIMING_CFG, 8, 5)
        if not running and master:
            # the master code reloads the whole loop state
            self.timing_known = True
        self.timing_events = [(bit, flag) for bit, flag in (("IRQ_LOCK_LOST", lost), ("IRQ_OVF_TIMING", saturated))]

    def _timing_finish(self, cycle, state):
        """A retry wanted in this cycle is taken if the state stays EQUALIZE and no swap runs, and then
        replaces every loop update of the cycle. The loop's events and outputs follow."""
        retry = self.retry_want and state == EQUALIZE and self.seq.state == EQUALIZE and not self.pending(cycle)
        if retry:
            self.timing.retry(*self.retry_saved)
            self.seq.retry()
            self.retry_clear_at = cycle + 1
            self.retry_cycles.append(cycle)
        for bit, flag in self.timing_events:
            if flag and not retry and self.timing_known:
                self.events.setdefault(cycle + 2, []).append(sec(bit))
        self.timing_events = []
        # settled(t + 1), which the first precursor hold follows
        if self.timing.settled != self.loop_settled:
            self.loop_settled = self.timing.settled
            self.settled_changes.append((cycle + 1, self.loop_settled))
        code = self.timing.code if self.timing_known else None
        if code != self.phases[-1][1]:
            self.phases.append((cycle + 1, code))

    def _watched(self):
        name, row, tap = self.run.watch.where
        return int(self.live.values[name][tap, row]), bool(self.live.known[name][tap, row])

    def _close(self):
        """Landings still in flight when reset rises leave their words open."""
        for cycle in sorted(self.landings):
            for _, action in self.landings[cycle]:
                names = getattr(action, "names", None)
                if names:
                    self.live.forget(names)
        if self.init_at is not None and self.stop + 1 <= self.init_at + INIT_WRITE + GROUPS - 1:
            self.live.forget(RECEIVE_NAMES + ("tfb",))
        self.landings = {}

    # management side

    def _write(self, cycle, write, judged=False):
        run = self.run
        regs = self.regs
        _, address, data, byteenable = write
        if self.run.trace.draining(cycle):
            offset = address - sec("SHADOW_BASE")
            if 0 <= offset < 1 << sec("WIN_OFS_W") and regs.shadow.read(offset) is not None and byteenable & 7:
                regs.shadow.forget_word(offset)
            return
        if not judged and address == sec("REG_CTRL") and (byteenable & 1 or not byteenable) and \
                (data ^ regs.words[address]) >> sec("CTRL_RATE") & 1:
            # a rate change is judged in e - 1 against the swap of e - 1 and e
            self.rate_writes.setdefault(cycle + 2, []).append(write)
            return
        regs.swap_pending = self.pending(cycle)
        regs.init_busy = self.seq.state == INIT
        regs.capture_busy = self.capture_busy(cycle)
        regs.start_in_flight = "START" in self.commands.values() or self.seq.start_waiting
        regs.init_due = self.seq.restart_waiting is not None or self.init_coming or (
            self.seq.first_cycle and bool(regs.words[sec("REG_CTRL")] >> sec("CTRL_AUTO_START") & 1))
        regs.capture_in_flight = "CAPTURE" in self.commands.values()
        regs.precoder_armed = self.precoder_armed
        regs.exchange = self.seq.state == EXCHANGE
        response, command = regs.write(address, data & 0xFFFFFFFF, byteenable)
        run.write_results[cycle] = response
        if command:
            name, swap_class = command
            if name == "SWAP":
                self._swap_start(cycle, swap_class)
            elif name == "ARM":
                self.arm_next = True
            else:
                self.commands[cycle + 3] = name
        elif address in regs.by_address and address != sec("REG_CMD"):
            self.effective.setdefault(cycle + 3, []).append((address, regs.words[address]))
        run.irq_point(cycle + 1, REGISTER_SLACK)

    def _swap_start(self, cycle, swap_class):
        run = self.run
        build = self.build
        number = self.data.number
        i0, start, switch, rx_done, tx_start, tx_done = run.schedule.swap(number, cycle, build)
        ends = []
        new = {}
        if swap_class & sec("SWAP_RX"):
            shadow = self.regs.shadow
            names = [n for n in RECEIVE_NAMES if FILTER_BY_NAME[n].present(build)]
            for name in names:
                values = shadow.values[name].T << GUARD
                new[name] = (values >> GUARD, bool(shadow.known[name].all()))
            if not all(new[n][1] for n in names):
                unwritten = sum(int((~shadow.known[n]).sum()) for n in names)
                run.problems.append(f"swap taken in cycle {cycle} brings in a receive set with {unwritten} "
                                    "words never written, so later decisions cannot be predicted")
            ends.append(rx_done)
        if swap_class & sec("SWAP_TX"):
            run.precoder_swap(number, cycle, tx_start)
            ends.append(tx_done)
        end = max(ends) if ends else NEVER
        self.swap = dict(write=cycle, switch=switch, end=end, new=new, precoder=bool(swap_class & sec("SWAP_TX")),
                         shadow_known={
            n: self.regs.shadow.known[n].copy() for n in new})
        run.swaps.append(dict(segment=number, write=cycle, swap_class=swap_class, i0=i0, start=start, switch=switch,
                              end=end))

    def _swap_commit(self):
        """Banks exchanged once every tap has passed the wavefront."""
        swap = self.swap
        shadow = self.regs.shadow
        for name, (values, _) in swap["new"].items():
            old_values = self.live.values[name]
            old_known = self.live.known[name]
            held = swap.get("held", {}).get(name)
            self.live.values[name] = values.astype(np.int64) << GUARD
            if held is not None:
                self.live.values[name][held[0]] = held[1]
            self.live.known[name] = swap["shadow_known"][name].T.copy()
            shadow.values[name] = (old_values >> GUARD).T.copy()
            shadow.known[name] = old_known.T.copy()
            self._changed(name)
        swap["new"] = {}

    def _swap_done(self, cycle):
        self.regs.swap_pending = False
        self.run.raise_irq(sec("IRQ_SWAP_DONE"), cycle)
        self.swap = None

    def _capture_start(self, cycle):
        if any(c.act < cycle <= c.end for c in self.captures):
            return
        field = self.controls.field
        address = sec("REG_CAPTURE_CFG")
        taps = self.taps["echo"]
        first = field(address, 0, 9)
        count = field(address, 16, 9)
        count = min(max(count, 1), taps)
        first = first if first < taps else 0
        capture = Capture(act=cycle, pair=field(address, 28, 2), first=first, count=count)
        if self.capture_ends:
            capture.end = self.capture_ends.pop(0)
            self.events.setdefault(capture.end + 2, []).append(sec("IRQ_CAPTURE_DONE"))
        # first sample of the tap's group whose group read comes in cycle act + 4 or later
        lag = CANCEL_LEAD
        for j in range(-lag, self.count - lag):
            if (j - first) % GROUPS == 0 and self.t0[j + lag] + CANCEL_DECIDE + 1 >= cycle + CAPTURE_SETTLE:
                capture.j0 = j
                break
        if capture.j0 is not None:
            last = capture.j0 + count - 1 + lag
            capture.last_decide = self.cycle_of(last) + CANCEL_DECIDE
        self.captures.append(capture)

    def _sample_precoder(self, values, base, offset, where):
        """A precoder word: the banks exchange when the swap is taken, so while a swap
        of the precoder class is pending either window may read either value."""
        name, row, tap = where
        regs = self.regs
        live = regs.live.read(offset) if regs.live.known[name][row, tap] else None
        shadow = regs.shadow.read(offset) if regs.shadow.known[name][row, tap] else None
        if self.swap is not None and self.swap.get("precoder"):
            choices = (live, shadow)
        else:
            choices = (live,) if base == sec("LIVE_BASE") else (shadow,)
        for value in choices:
            values.add(None if value is None else value & 0xFFFFFFFF)

    def _sample(self, watch, cycle):
        """Model values of one watched read word as it stands in this cycle."""
        values = self.samples.setdefault(watch["id"], set())
        address = watch["address"]
        regs = self.regs
        base = address & ~0xFFF
        offset = address & 0xFFF
        if base in (sec("LIVE_BASE"), sec("SHADOW_BASE")):
            where = decode(self.build, offset)
            if where is not None and where[0] == "thp":
                self._sample_precoder(values, base, offset, where)
                return
            if where is not None and where[0] == "tfb":
                values.add(None if base != sec("LIVE_BASE") else self._word_or_none("tfb", where))
                return
            if where is None or where[0] not in RECEIVE_NAMES:
                values.add(None)
                return
            name, row, tap = where
            live = self.live.word(name, row, tap)
            shadow = regs.shadow.read(offset) if regs.shadow.known[name][row, tap] else None
            if self.swap is not None and name in self.swap["new"]:
                # each word reads its old or its new value while the banks exchange
                new_live = int(self.swap["new"][name][0][tap, row]) if self.swap["shadow_known"][name][row, tap] \
                    else None
                choices = (live, new_live) if base == sec("LIVE_BASE") else (shadow, live)
            else:
                choices = (live,) if base == sec("LIVE_BASE") else (shadow,)
            for value in choices:
                values.add(None if value is None else value & 0xFFFFFFFF)
            return
        regs.swap_pending = self.pending(cycle)
        regs.init_busy = self.seq.state == INIT
        regs.capture_busy = self.capture_busy(cycle)
        regs.frozen = self.frozen(cycle)
        regs.train_state = self.seq.state
        regs.precoder_armed = self.precoder_armed
        regs.set_ready = bool(self.build.thp) and self.state_before in (EXCHANGE, TRACK)
        if self.timing_known:
            regs.phase_code = self.timing.code
            regs.lock = self.timing.lock
            regs.retries = self.timing.retries
        elif address in (sec("REG_PHASE"), REG_ACQ_TRY):
            values.add(None)
            return
        elif address == sec("REG_STATUS"):
            for lock in (False, True):
                regs.lock = lock
                values.add(regs.read(address)[0])
            return
        regs.mse = self.seq.mse
        regs.snr_mse = self.mse_shown[0]
        values.add(regs.read(address)[0])

    def _word_or_none(self, name, where):
        _, row, tap = where
        value = self.live.word(name, row, tap)
        return None if value is None else value & 0xFFFFFFFF

    # initialization and the first precursor hold

    def _init_writes(self, cycle):
        first = self.init_at + INIT_WRITE
        group = cycle - first
        if group < 0:
            return
        if group == 0:
            self.echo_before_init[self.init_at] = self.live.values["echo"] >> GUARD, self.live.known["echo"].copy()
            self._clear_receive()
        for name in ("echo", "next", "fext"):
            self.live.values[name][group::GROUPS] = 0
            self.live.known[name][group::GROUPS] = True
            self._changed(name)
        if group == GROUPS - 1:
            self.init_at = None

    def _clear_receive(self):
        """FFE to FFE_INIT.VALUE at the main tap, DFE and training feedback to zero, guard bits zero."""
        ffe = np.zeros_like(self.live.values["ffe"])
        ffe[self.pre] = int(sign_extend(self.controls.field(REG_FFE_INIT, 0, COEF_W), COEF_W)) << GUARD
        self.live.values["ffe"] = ffe
        self.live.known["ffe"][...] = True
        self.live.values["dfe"][...] = 0
        self.live.known["dfe"][...] = True
        self._changed("ffe")
        self._changed("dfe")
        if self.build.thp:
            self.live.values["tfb"][...] = 0
            self.live.known["tfb"][...] = True
            self._changed("tfb")

    def _hold_read(self):
        tap = self.pre - 1
        if tap < 0:
            return None
        return self.live.values["ffe"][tap].copy(), self.live.known["ffe"][tap].copy()

    def _hold(self, kept=None, drift=None):
        """First precursor at the end of t + 1: FFE_HOLD.VALUE as it stands in t + 1, or with
        SOURCE set the live value it had in t + 1. drift is (t + 1, main tap of t times RATIO of t)
        with DRIFT and lock in t, and the kept value then steps toward half the product when an
        FFE update of every tap lands at the end of t + 1."""
        tap = self.pre - 1
        if tap < 0:
            return
        if kept is None:
            value = int(sign_extend(self.controls.field(REG_FFE_HOLD, 0, COEF_W), COEF_W)) << GUARD
            known = True
        else:
            value, known = kept
            if drift is not None and self.ffe_full_landed == drift[0]:
                twice = 2 * value
                value = np.where(twice < drift[1], np.minimum(value + HOLD_DRIFT_STEP, LIVE_MAX),
                                 np.where(twice > drift[1], value - HOLD_DRIFT_STEP, value))
        self.live.values["ffe"][tap] = value
        self.live.known["ffe"][tap] = known
        self._changed("ffe")
        if self.swap is not None and "ffe" in self.swap["new"]:
            self.swap.setdefault("held", {})["ffe"] = (tap, value)
            values, known = self.swap["new"]["ffe"]
            values = values.copy()
            values[tap] = value >> GUARD
            self.swap["new"]["ffe"] = (values, known)

    # datapath, in the order of the cycles of beat b

    def _transmit(self, m, cycle):
        pad = self.pad
        quiet = bool(self.data.ctrl_quiet[m]) or self.seq.state == QUIET
        self.quiet[m] = quiet
        if not quiet:
            self.levels[pad + m] = self.tx_levels[m]
        if self.build.thp:
            self._precode(m, cycle, quiet)

        source = self.chain_source[m]
        echo_symbols = self.symbols[source, ECHO_AGGRESSOR]
        next_symbols = self.symbols[source[PATH_VICTIM], PATH_AGGRESSOR]
        echo, echo_known = self._taps("echo", base=m)
        nxt, next_known = self._taps("next", base=m)
        self.echo_sum[pad + m:pad + m + echo.shape[0]] += echo * echo_symbols
        self.next_sum[pad + m:pad + m + nxt.shape[0]] += nxt * next_symbols
        if not (echo_known and next_known and (self.symbols_ok or self.symbol_ok[source].all())):
            self.replica_bad[pad + m:pad + m + max(echo.shape[0], nxt.shape[0])] = True

        thp = bool(self.build.thp)
        echo_row = self.echo_sum[pad + m].tolist()
        next_row = self.next_sum[pad + m].tolist()
        replicas = [echo_row[p] + next_row[3 * p] + next_row[3 * p + 1] + next_row[3 * p + 2] for p in range(PAIRS)]
        trimmed = self.trimmed[m].tolist()
        self.residual[pad + m] = [residual_one(t, r, thp) for t, r in zip(trimmed, replicas)]
        self.residual_ok[pad + m] = not (self.replica_bad[pad + m] or self.data.residual_bad[m]
                                         or not self.trimmed_known[m])
        self._datapath_overflow("OVF_FFE", m, self.residual_ok[pad + m],
                                lambda: any(residual_saturates(t, r, thp) for t, r in zip(trimmed, replicas)), cycle)

    def _precode(self, m, cycle, quiet):
        """v(m) into the transmit history, from the precoder epoch of beat m."""
        row = self.pad + m
        epochs = self.run.states[self.data.number].thp_epochs
        taps = None
        for first, values in epochs:
            if first <= m:
                taps = values
        if quiet:
            self.symbols[row] = 0
            return
        if taps is not None and (self.symbols_ok or self.symbol_ok[row - THP_TAPS:row].all()):
            past = self.symbols[row - THP_TAPS:row][::-1]
            feedback = (taps * past.T).sum(axis=1).tolist()
            self.symbols[row] = [wrap_int(((level << PRECODE_UP) - value) >> FB_COEF_FRAC, THP_W)
                                 for level, value in zip(self.levels[row].tolist(), feedback)]
            return
        # a beat with unknown taps or history is taken from m_txdac
        word = self.run.trace.txdac.get(cycle + TXDAC_LAT)
        if word is None:
            self.symbol_ok[row] = False
            self.symbols_ok = False
        else:
            self.symbols[row] = unpack(word, sec("TXDAC_W"), PAIRS)

    def _broadcast(self, j, cycle):
        pad = self.pad
        seq = self.seq
        if seq.state == CANCEL:
            seq.sample_cancel(cycle + CANCEL_MON_LAND - RES_LAT - 1, self.trimmed[j].tolist(),
                              self.residual[pad + j].tolist())
        shift = self.shift("ffe")
        if shift != STEP_STOP:
            rho = self._dither("ffe", PAIRS, shift)
            self.ffe_step[pad + j] = dither.step_values(self.residual[pad + j].tolist(), shift, STEP_P["ffe"], rho)
            self.ffe_step_ok[pad + j] = self.residual_ok[pad + j]

    def _ffe(self, i, cycle):
        pad = self.pad
        taps, known = self._taps("ffe", base=i - self.pre)
        first = pad + i - self.pre
        self.ffe_sum[first:first + taps.shape[0]] += taps * self.residual[pad + i]
        if not (known and self.residual_ok[pad + i]):
            self.y_bad[first:first + taps.shape[0]] = True
        n = i - self.pre
        if n >= 0:
            raw = [(value + FFE_HALF) >> FFE_SHIFT for value in self.ffe_sum[pad + n].tolist()]
            self.y[n] = [min(max(value, FFE_OUT_MIN), FFE_OUT_MAX) for value in raw]
            self._datapath_overflow("OVF_FFE", n, not self.y_bad[pad + n],
                                    lambda: any(not FFE_OUT_MIN <= value <= FFE_OUT_MAX for value in raw), cycle)

    def _short(self, n, taps_dfe, lags_fext):
        row = self.pad + n
        thp = self.build.thp
        total = [0] * PAIRS
        known = True
        if taps_dfe and not thp:
            dfe, dfe_known = self._tap_rows("dfe", uniform=n)
            known &= dfe_known
            for k in taps_dfe:
                if k <= len(dfe):
                    for p, (tap, value) in enumerate(zip(dfe[k - 1], self.hat[row - k].tolist())):
                        total[p] += tap * value
                    known &= bool(self.hat_ok[row - k])
        if taps_dfe and thp:
            self._training_short(n, taps_dfe)
        if lags_fext:
            fext, fext_known = self._tap_rows("fext", uniform=n)
            known &= fext_known
            for lag in lags_fext:
                if lag - 2 >= len(fext):
                    continue
                taps = fext[lag - 2]
                if thp and lag >= REBUILT_LAG:
                    source = self.operand[row - lag].tolist()
                    products = [(tap * source[q] + OPERAND_HALF) >> THP_FRAC
                                for tap, q in zip(taps, PATH_AGGRESSOR_LIST)]
                    known &= bool(self.operand_ok[row - lag])
                else:
                    source = self.hat[row - lag].tolist()
                    products = [tap * source[q] for tap, q in zip(taps, PATH_AGGRESSOR_LIST)]
                    known &= bool(self.hat_ok[row - lag])
                for p in range(PAIRS):
                    total[p] += products[3 * p] + products[3 * p + 1] + products[3 * p + 2]
        self.partial[row] -= total
        if not known:
            self.feedback_bad[row] = True

    def _training_short(self, n, taps):
        """Training feedback taps 1 to 4, in the cycles of the DFE build's taps."""
        row = self.pad + n
        values, known = self._tap_rows("tfb", uniform=n)
        total = [0] * PAIRS
        for k in taps:
            if k <= len(values):
                for p, (tap, value) in enumerate(zip(values[k - 1], self.hat[row - k].tolist())):
                    total[p] += tap * (TFB_LEVEL if value >= 0 else -TFB_LEVEL)
                known &= bool(self.hat_ok[row - k])
        self.training_partial[row] += total
        if not known:
            self.training_bad[row] = True

    @staticmethod
    def _operand_products(taps, operands):
        """X * o rounded back to the 14 fraction bits of the slicer, product by product."""
        return (taps * operands + (1 << (THP_FRAC - 1))) >> THP_FRAC

    def _short_far(self, b, cycle):
        if b - self.pre >= 0:
            self._short(b - self.pre, (3, 4), (3,) if self.build.thp else (3, 4))

    def _short_mid(self, b, cycle):
        if b - self.pre >= 0:
            self._short(b - self.pre, (2,), (2, REBUILT_LAG) if self.build.thp else (2,))

    def _short_near(self, b, cycle):
        if b - self.pre >= 0:
            self._short(b - self.pre, (1,), ())

    def _slice(self, b, cycle):
        n = b - self.pre
        if n < 0 or n >= self.decisions:
            return
        row = self.pad + n
        thp = self.build.thp
        pam2 = self.seq.state in PAM2_STATES
        self.pam2[row] = pam2
        if thp:
            self._rebuild_ahead(n)
        z = [y + partial - dfe - fext for y, partial, dfe, fext in
             zip(self.y[n].tolist(), self.partial[row].tolist(), self.dfe_tail[row].tolist(),
                 self.fext_tail[row].tolist())]
        training_bad = False
        if thp and pam2:
            z = [value - (partial + tail) for value, partial, tail in
                 zip(z, self.training_partial[row].tolist(), self.training_tail[row].tolist())]
            training_bad = bool(self.training_bad[row])
        if thp:
            index, soft, error, unfolded = zip(*[slice_modulo_one(value, pam2) for value in z])
        else:
            index, soft, error = zip(*[slice_one(value, pam2) for value in z])
            unfolded = [2 * value - 15 for value in index]
        self.index[n] = index
        self.soft[n] = soft
        self.z[n] = z
        known = not (self.y_bad[row] or self.feedback_bad[row] or training_bad)
        self.known[n] = known
        data = self.data
        saturates = slice_modulo_saturates if thp else slice_saturates
        self._datapath_overflow("OVF_SLICER", n, known and not data.undefined[n],
                                lambda: any(saturates(value, pam2) for value in z), cycle)
        forced = n < data.flush_from or data.undefined[n] or not known
        # A held decision enters the history as 0, and in the DFE build its
        # error is taken against level 0 as well
        held = n < self.build.held
        if forced and data.design_present[n]:
            levels = [2 * value - 15 for value in data.design_index[n].tolist()]
            design_soft = data.design_soft[n].tolist()
            error = [min(max(value - (level << SOFT_FRAC), ERR_MIN), ERR_MAX)
                     for value, level in zip(design_soft, [0] * PAIRS if held and not thp else levels)]
            self.error_ok[row] = True
            if held:
                self.hat[row] = 0
                self.hat_ok[row] = True
            elif thp:
                # u is not on the port; the model's modulo count holds where its soft value agrees
                self.hat[row] = [level + (u - (2 * i - 15)) for level, u, i in zip(levels, unfolded, index)]
                self.hat_ok[row] = not self.y_bad[row] and list(soft) == design_soft
            else:
                self.hat[row] = levels
                self.hat_ok[row] = True
        elif held:
            if not thp:
                error = [min(max(value, ERR_MIN), ERR_MAX) for value in soft]
            self.hat[row] = 0
            self.hat_ok[row] = True
            self.error_ok[row] = known or not forced
        else:
            self.hat[row] = unfolded
            self.hat_ok[row] = known or not forced
            self.error_ok[row] = known or not forced
        self.error[row] = error
        self.errq[row] = [min(max(value >> ERRQ_SHIFT, ERRQ_MIN), ERRQ_MAX) for value in error]

    # partner sequence rebuilt for FEXT (THP build)

    def _rebuild_ahead(self, n):
        """Taps 2 to 24 of the rebuild of decision n, as they stand in the slicer's cycle."""
        pad = self.pad
        track = self.seq.state == TRACK
        self.track[pad + n] = track
        if not track:
            return
        taps, known = self._taps("tfb")
        self.partner_set = taps
        past = self.rebuilt[pad + n - THP_TAPS:pad + n - 1][::-1]
        self.rebuild_partial[pad + n] = (taps[1:] * past).sum(axis=0)
        self.rebuilt_ok[pad + n] = known and bool(self.rebuilt_ok[pad + n - THP_TAPS:pad + n - 1].all())

    def _rebuild(self, b, cycle):
        """w(n) through tap 1 as it stands one cycle after the slicer's, and the operand o(n)."""
        n = b - self.pre
        if n < 0 or n >= self.decisions:
            return
        row = self.pad + n
        unfolded = self.hat[row]
        if not self.track[row]:
            self.operand[row] = unfolded << THP_FRAC
            self.operand_ok[row] = self.hat_ok[row]
            return
        taps, known = self._taps("tfb")
        frac = sec("FB_COEF_FRAC")
        total = (unfolded << (frac + THP_FRAC)) - self.rebuild_partial[row] - taps[0] * self.rebuilt[row - 1]
        self.rebuilt[row] = wrap(total >> frac, sec("THP_W"))
        ok = bool(self.rebuilt_ok[row] and known and self.rebuilt_ok[row - 1] and self.hat_ok[row])
        self.rebuilt_ok[row] = ok
        self.operand[row] = self.rebuilt[row]
        self.operand_ok[row] = ok

    def _dfe_tail(self, b, cycle):
        d = b - self.pre
        if d < 0:
            return
        pad = self.pad
        if self.build.thp:
            self._training_tail(d)
            return
        taps, known = self._taps("dfe", base=d + 1)
        if taps.shape[0] < TABLE_TAPS + 1:
            return
        first = pad + d + TABLE_TAPS + 1
        self.dfe_tail[first:first + taps.shape[0] - TABLE_TAPS] += taps[TABLE_TAPS:] * self.hat[pad + d]
        if not (known and self.hat_ok[pad + d]):
            self.feedback_bad[first:first + taps.shape[0] - TABLE_TAPS] = True

    def _training_tail(self, d):
        """Training feedback taps from 5 on, a transposed chain fed with b(d)."""
        pad = self.pad
        taps, known = self._taps("tfb")
        if taps.shape[0] < TABLE_TAPS + 1:
            return
        first = pad + d + TABLE_TAPS + 1
        span = taps.shape[0] - TABLE_TAPS
        levels = [TFB_LEVEL if value >= 0 else -TFB_LEVEL for value in self.hat[pad + d].tolist()]
        self.training_tail[first:first + span] += taps[TABLE_TAPS:] * np.array(levels, dtype=np.int64)
        if not (known and self.hat_ok[pad + d]):
            self.training_bad[first:first + span] = True

    def _fext_chain(self, b, cycle):
        d = b - self.pre - CHAIN_LAG
        if d < 0:
            return
        pad = self.pad
        taps, known = self._taps("fext", base=d + 2)
        tail = taps.shape[0] - (CHAIN_LAG - 2)
        if tail <= 0:
            return
        if self.build.thp:
            products = self._operand_products(taps[CHAIN_LAG - 2:], self.operand[pad + d][PATH_AGGRESSOR])
            source_ok = self.operand_ok[pad + d]
        else:
            products = taps[CHAIN_LAG - 2:] * self.hat[pad + d][PATH_AGGRESSOR]
            source_ok = self.hat_ok[pad + d]
        first = pad + d + CHAIN_LAG
        self.fext_tail[first:first + tail] += products.reshape(tail, PAIRS, 3).sum(axis=2)
        if not (known and source_ok):
            self.feedback_bad[first:first + tail] = True

    # adaptation

    def _adapting(self, cycle):
        return self.seq.state in ADAPTING and not self.frozen(cycle)

    def _gain_gear(self):
        return self.seq.state == EQUALIZE and self.seq.gear < self.controls.field(
            GAIN_GEARS_ADDRESS, GAIN_GEARS_LSB, GAIN_GEARS_W)

    def _feedback_updates(self, b, cycle):
        m = b - self.pre
        if m < 0:
            return
        pad = self.pad
        seq = self.seq
        if seq.state in MSE_STATES:
            seq.sample_mse(cycle + MSE_LAND - FB_DECIDE - 1, self.error[pad + m].tolist())
            self.mse_taken[pad + m] = True
        if not self._adapting(cycle):
            return
        shifts = {name: self.shift(name) for name in ("ffe", "dfe", "fext")}
        if all(shift == STEP_STOP for shift in shifts.values()):
            return
        direction = sign(self.error[pad + m])
        error_ok = bool(self.error_ok[pad + m])
        gain = self._gain_gear()

        shift = shifts["ffe"]
        if shift != STEP_STOP and gain:
            # only the main tap moves in the gain gears
            main = slice(self.pre, self.pre + 1)
            ok = error_ok and bool(self.ffe_step_ok[pad + m])
            self._update(cycle + 1, "ffe", main, -direction * self.ffe_step[pad + m:pad + m + 1], ok)
        elif shift != STEP_STOP:
            taps = self.taps["ffe"]
            rows = slice(pad + m + self.pre - taps + 1, pad + m + self.pre + 1)
            steps = self.ffe_step[rows][::-1]
            ok = error_ok and bool(self.ffe_step_ok[rows].all())
            self._update(cycle + 1, "ffe", slice(None), -direction * steps, ok)
        if gain:
            return

        shift = shifts["dfe"]
        if shift != STEP_STOP and not self.build.thp:
            taps = self.taps["dfe"]
            regressors = self.hat[pad + m - taps:pad + m][::-1]
            ok = error_ok and bool(self.hat_ok[pad + m - taps:pad + m].all())
            rho = self._dither("dfe", PAIRS, shift)
            self._update(cycle + 1, "dfe", slice(None), direction * dither.step(regressors, shift, STEP_P["dfe"], rho),
                         ok)

        shift = shifts["dfe"]
        if shift != STEP_STOP and self.build.thp and seq.state == EQUALIZE:
            taps = self.taps["tfb"]
            regressors = training_level(self.hat[pad + m - taps:pad + m][::-1])
            ok = error_ok and bool(self.hat_ok[pad + m - taps:pad + m].all())
            rho = self._dither("tfb", PAIRS, shift)
            self._update(cycle + 1, "tfb", slice(None), direction * dither.step(regressors, shift, STEP_P["tfb"], rho),
                         ok)

        shift = shifts["fext"]
        if shift != STEP_STOP:
            group = m % GROUPS
            lags = self.fext_lags[group]
            rho = self._dither("fext", PATHS, shift)
            self.fext_log.append((m, shift))
            if len(lags):
                rows = pad + m - lags
                regressors = self.hat[rows[:, None], PATH_AGGRESSOR]
                ok = error_ok and bool(self.hat_ok[rows].all())
                delta = direction[PATH_VICTIM] * dither.step(regressors, shift, STEP_P["fext"], rho)
                if self.build.thp:
                    # lags from REBUILT_LAG on step with the operand o, one operand LSB on one live LSB
                    rebuilt = lags >= REBUILT_LAG
                    operands = self.operand[pad + m - lags[rebuilt]][:, PATH_AGGRESSOR]
                    delta[rebuilt] = direction[PATH_VICTIM] * dither.step(operands, shift, STEP_P_OPERAND, rho)
                    ok = ok and bool(self.operand_ok[pad + m - lags[rebuilt]].all())
                self._update(cycle + GROUP_LAND, "fext", slice(group, None, GROUPS), delta, ok)

    def _take_ffe_quant(self, b, cycle):
        j = b - CANCEL_LEAD
        taps, known = self._ffe_live_for_quant(cycle)
        # quantized where a filtered update uses it
        self.ffe_quant[j] = (taps >> GUARD, self.filt_shift_before, known)

    def _ffe_live_for_quant(self, cycle):
        swap = self.swap
        values = self.live.values["ffe"]
        known = self._all_known("ffe")
        if swap is None or "ffe" not in swap["new"]:
            return values, known
        # tap k has exchanged once it formed its product for output M
        mixed = values.copy()
        new_values, new_known = swap["new"]["ffe"]
        for k in range(mixed.shape[0]):
            if cycle >= self.cycle_of(swap["switch"] + self.pre - k) + RES_LAT + 1:
                mixed[k] = new_values[k] << GUARD
        return mixed, known and new_known

    def _canceller_updates(self, b, cycle):
        j = b - CANCEL_LEAD
        ffe_taps, quant_shift, quant_known = self.ffe_quant.pop(j, (None, 0, False))
        monitors, weights, main_known, armed = self.rule_read.pop(j, (None, [0] * PAIRS, False, None))
        offsets = self.offset_read.pop(j, 0)
        if not self._adapting(cycle):
            return
        pad = self.pad
        seq = self.seq
        if seq.state == CANCEL:
            error = self.residual[pad + j]
            ok = bool(self.residual_ok[pad + j]) and j >= 0
        elif self.controls.ctrl("FILTERED"):
            quant = quantize_ffe(ffe_taps, quant_shift)
            taps = quant.shape[0]
            rows = slice(pad + j - self.pre, pad + j - self.pre + taps)
            error = (quant * self.errq[rows]).sum(axis=0)
            ok = quant_known and bool(self.error_ok[rows].all())
        else:
            error = self.error[pad + j]
            ok = bool(self.error_ok[pad + j])
        group = j % GROUPS
        if monitors:
            cancel = seq.state == CANCEL
            powers = [steprule.error_power(cancel, residual, mse, main) for residual, mse, main in zip(*monitors)]
        else:
            powers = [steprule.POWER_MIN] * PAIRS
        source = pad + j - ALIGN_OFFSET - self.data.align[max(j, 0)]
        # an average still filling after INIT gives the table step and adds nothing
        armed = bool(armed and armed[seq.state == CANCEL])
        if not armed:
            weights = [0] * PAIRS
        if self.shift("echo") != STEP_STOP and armed:
            self._land(cycle + 1, UPDATE, self._weight_landing(cycle + 1, powers))
        if self.controls.field(steprule.REG_STEP_RULE, 0, 1):
            direction = [1 if value >= 0 else -1 for value in error.tolist()]
            self._rule_updates(cycle, j, direction, ok and (main_known or seq.state == CANCEL), group, source,
                               powers, weights, offsets, armed)
            return

        direction = sign(error)

        shift = self.shift("echo")
        if shift != STEP_STOP:
            taps = np.arange(group, self.taps["echo"], GROUPS)
            # updates of a pair under capture are dropped and leave its word alone
            updating = np.ones(PAIRS, dtype=bool)
            for capture in self.captures:
                if capture.act < cycle <= capture.last_decide:
                    updating[capture.pair] = False
            rho = self._dither("echo", PAIRS, shift, updating)
            if len(taps):
                rows = source[None, :] - taps[:, None]
                regressors = self.symbols[rows, np.arange(PAIRS)]
                delta = direction * dither.step(regressors, shift, self.step_p["echo"], rho) * updating
                self._update(cycle + GROUP_LAND, "echo", slice(group, None, GROUPS), delta,
                             ok and (self.symbols_ok or bool(self.symbol_ok[rows].all())), made=updating)

        shift = self.shift("next")
        if shift != STEP_STOP:
            taps = np.arange(group, self.taps["next"], GROUPS)
            rho = self._dither("next", PATHS, shift)
            if len(taps):
                rows = source[PATH_VICTIM][None, :] - taps[:, None]
                regressors = self.symbols[rows, PATH_AGGRESSOR]
                delta = direction[PATH_VICTIM] * dither.step(regressors, shift, self.step_p["next"], rho)
                self._update(cycle + GROUP_LAND, "next", slice(group, None, GROUPS), delta,
                             ok and (self.symbols_ok or bool(self.symbol_ok[rows].all())))

    def _rule_inputs(self, b, cycle):
        """S_p and W_p as they stand in G - 3."""
        j = b - CANCEL_LEAD
        taps, known = self._ffe_live_for_quant(cycle)
        main = (taps[self.pre] >> GUARD).tolist()
        # CANCEL or not is told by the state of G, so S_p is worked out there from what is read now
        monitors = (list(self.seq.res), list(self.seq.mse), main)
        leak = 1 << self.controls.field(REG_MSE_CFG, 0, 4)
        armed = {True: self.seq.res_count >= leak, False: self.seq.mse_count >= leak}
        self.rule_read[j] = (monitors, list(self.weight), known, armed)
        if self.rule_log is not None:
            self.rule_monitors[j] = (list(self.seq.res), list(self.seq.mse), main, self.seq.res_count,
                                     self.seq.mse_count)

    def _rule_offsets(self, b, cycle):
        self.offset_read[b - CANCEL_LEAD] = self.controls.field(steprule.REG_STEP_OFFSET, 0, 32)

    def _weight_landing(self, landing, powers):
        def apply():
            cap = self.controls.field(steprule.REG_W_CAP, 0, 32)
            self.weight = [steprule.accumulate(w, s, cap) for w, s in zip(self.weight, powers)]
        apply.label = f"W increment decided in cycle {landing - 1}"
        return apply

    def _rule_updates(self, cycle, j, direction, ok, group, source, powers, weights, offsets, armed):
        """Echo and NEXT updates with the step rule's quarter-bit shifts, the table as their cap."""
        shifts = {}
        for name in ("echo", "next"):
            table = self.shift(name)
            offset = steprule.signed_offset(offsets, name)
            shifts[name] = [steprule.shift_used(table, powers[p], weights[p], offset) for p in range(PAIRS)]
        if self.rule_log is not None:
            self.rule_log.append(dict(cycle=cycle, state=self.seq.state, monitors=self.rule_monitors.pop(j, None),
                                      powers=list(powers), weights=list(weights), echo=shifts["echo"],
                                      next=shifts["next"], tables=(self.shift("echo"), self.shift("next")),
                                      armed=armed))
        p_bits = self.step_p["echo"]

        # updates of a pair under capture are dropped and leave its word alone
        updating = [True] * PAIRS
        for capture in self.captures:
            if capture.act < cycle <= capture.last_decide:
                updating[capture.pair] = False
        signs = direction
        for name, victims, aggressors in (("echo", ECHO_VICTIM, ECHO_AGGRESSOR),
                                          ("next", PATH_VICTIM_LIST, PATH_AGGRESSOR)):
            # multiplier and right shift of each victim pair's step, None for a pair that makes no update
            terms = []
            for p, quarter in enumerate(shifts[name]):
                if quarter is None or name == "echo" and not updating[p]:
                    terms.append(None)
                    continue
                whole = (quarter >> 2) + steprule.MANTISSA_BITS
                mantissa = steprule.MANTISSA[quarter & 3]
                terms.append((mantissa << (p_bits - whole), 0) if whole <= p_bits else (mantissa, whole - p_bits))
            if all(term is None for term in terms):
                continue

            # per column: multiplier, dither addend, shift and sign; a column that drops bits uses its word
            first = dither.BASE[name]
            rho = self.rho
            columns = []
            for c, p in enumerate(victims):
                term = terms[p]
                if term is None:
                    columns.append((0, 0, 0, 0))
                    continue
                multiplier, drop = term
                if drop:
                    word = rho[first + c]
                    rho[first + c] = dither.advance_word(word)
                    columns.append((multiplier, word & ((1 << drop) - 1), drop, signs[p]))
                else:
                    columns.append((multiplier, 0, 0, signs[p]))
            taps = self.group_taps[name][group]
            if not len(taps):
                continue
            sources = source if name == "echo" else source[PATH_VICTIM]
            rows = sources[None, :] - taps
            multiplier, addend, drop, sign_used = np.array(columns, dtype=np.int64).T
            delta = ((self.symbols[rows, aggressors] * multiplier + addend) >> drop) * sign_used
            made = np.array([terms[p] is not None for p in victims], dtype=bool)
            self._update(cycle + GROUP_LAND, name, slice(group, None, GROUPS), delta,
                         ok and (self.symbols_ok or bool(self.symbol_ok[rows].all())), made=made)

    def _update(self, landing, name, rows, delta, ok, made=None):
        """An update landing at the end of cycle landing.

        made, per column, leaves out the columns that make no update, so an
        unknown update leaves their words known."""
        decided = landing - (1 if name in ("ffe", "dfe", "tfb") else GROUP_LAND)
        ok = ok and not self._misaligned(decided)

        def apply():
            if name == "ffe" and rows == slice(None):
                self.ffe_full_landed = landing
            values = self.live.values[name]
            result, overflow = saturate_live(values[rows] + delta)
            values[rows] = result
            if not ok:
                if made is None:
                    self.live.known[name][rows] = False
                else:
                    self.live.known[name][rows] &= ~made
            if overflow:
                self._overflow(name, landing)
            self._changed(name, known=not ok)
        apply.names = (name,)
        apply.label = f"{name} update decided in cycle {decided}"
        self._land(landing, UPDATE, apply)

    def _misaligned(self, cycle):
        windows = self.data.misaligned
        k = bisect.bisect_right(windows, (cycle, NEVER)) - 1
        return k >= 0 and cycle < windows[k][1]

    def _divergence(self, b, cycle):
        n = b - self.pre
        if n >= 0 and self.mse_taken[self.pad + n]:
            self.seq.count_divergence(self.controls)

    def _capture_read(self, b, cycle):
        j = b - CANCEL_LEAD
        for capture in self.captures:
            if capture.j0 is None or not capture.j0 <= j < capture.j0 + capture.count:
                continue
            tap = (capture.first + j - capture.j0) % self.taps["echo"]
            capture.words[j - capture.j0] = {self.live.word("echo", capture.pair, tap)}
            capture.taps[j - capture.j0] = tap
            capture.reads.append(cycle - 1)

    def _overlap_init(self, capture):
        """A snapshot read while INIT writes its zeros holds old or zero values tap by tap."""
        if not capture.reads:
            return
        first, last = min(capture.reads), max(capture.reads)
        for entry, (values, known) in self.echo_before_init.items():
            if first > entry + INIT_WRITE + GROUPS - 1 or last < entry + INIT_WRITE:
                continue
            for number, tap in capture.taps.items():
                old = int(values[tap, capture.pair]) if known[tap, capture.pair] else None
                capture.words[number] |= {0, old}

    # results

    def packets(self):
        """Model diagnostics packets, or None where open.

        A packet is a list of beats (symbols, sop, eop, empty), and each of the
        four symbols is the set of 32-bit values it may carry, or ANY_WORD for
        a word that is undefined."""
        result = []
        for capture in self.captures:
            self._overlap_init(capture)
            if capture.j0 is None or len(capture.words) < capture.count:
                result.append(None)
                continue
            header = [capture.pair << 28 | capture.count << 16 | capture.first, capture.j0 & 0xFFFFFFFF, 0, 0]
            beats = [[{symbol} for symbol in header]]
            words = [ANY_WORD if None in capture.words[c] else {value & 0xFFFFFFFF for value in capture.words[c]}
                     for c in range(capture.count)]
            for first in range(0, capture.count, 4):
                chunk = words[first:first + 4]
                beats.append(chunk + [{0}] * (4 - len(chunk)))
            packet = []
            for number, symbols in enumerate(beats):
                last = number == len(beats) - 1
                empty = (4 - capture.count % 4) % 4 if last else 0
                packet.append((symbols, int(number == 0), int(last), empty))
            result.append(packet)
        return result
