"""Cycle reference of the start-up sequencer and its monitors, from the
specification sections Start-up sequence and Unit boundaries."""

import math
import sys
from dataclasses import dataclass, field
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[3]))
from params import PAIRS, sec  # noqa: E402
# The monitor arithmetic is the reference model's own
from dv.model.sequencer import leak, mse_code  # noqa: E402

IDLE = sec("ST_IDLE")
INIT = sec("ST_INIT")
CANCEL = sec("ST_CANCEL")
QUIET = sec("ST_QUIET")
EQUALIZE = sec("ST_EQUALIZE")
TRACK = sec("ST_TRACK")
STATE_NAMES = {IDLE: "IDLE", INIT: "INIT", CANCEL: "CANCEL", QUIET: "QUIET",
               EQUALIZE: "EQUALIZE", TRACK: "TRACK"}

MSE_MAX = (1 << sec("MSE_W")) - 1
SNR_MAX = (1 << sec("SNR_W")) - 1
GEARS = sec("GEARS")
MSE_LAND = sec("MSE_LAND") - sec("LAT_CYCLES")
CANCEL_LAND = sec("CANCEL_MON_LAND") - sec("ING_LAT") - 1
TRIM_W = sec("TRIM_W")
RES_W = sec("RES_W")
ERR_W = sec("ERR_W")
UNLOCKED_MAX = (1 << 20) - 1

# SNR_p follows MSE_p by this many cycles, the pipeline of the design
SNR_LAG = 2


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def snr_of(mse):
    """SNR_p in Q8.8 dB from MSE_p, as the formula in Monitors gives it."""
    if mse == 0:
        return SNR_MAX
    lead = mse.bit_length() - 1
    frac = ((mse << 5) >> lead) & 31
    g = 256 * (lead - 16) + math.floor(256 * math.log2(1 + frac / 32) + 0.5)
    return min(SNR_MAX, max(0, sec("SNR_BASE") - ((sec("SNR_SLOPE") * g) >> 8)))


@dataclass
class Config:
    rate: int = 0
    master: int = 0
    auto_start: int = 1
    auto_retrain: int = 1
    cancel_len: int = 0x18000
    equalize_len: int = 0x20000
    gear_len_0: int = 0x8000
    gear_len_1: int = 0x8000
    gear_len_2: int = 0x8000
    cancel_check: int = 0x0F
    mse_eq: int = 0x400
    mse_div: int = 0x4000
    div_count: int = 0x1000
    mse_leak: int = 0xA
    lock_limit: int = 0


@dataclass
class Inputs:
    reset: int = 0
    sample_valid: int = 0
    cmd_start: int = 0
    cmd_halt: int = 0
    swap_pending: int = 0
    ing_valid: int = 0
    ing: list = field(default_factory=lambda: [0] * PAIRS)
    res_valid: int = 0
    res: list = field(default_factory=lambda: [0] * PAIRS)
    slc_valid: int = 0
    err: list = field(default_factory=lambda: [0] * PAIRS)
    timing_lock: int = 0
    acq_retry_want: int = 0


@dataclass
class Shown:
    """Everything the sequencer shows in one cycle."""
    state: int = IDLE
    gear: int = 0
    init_busy: int = 0
    init_start: int = 0
    retrain_req: int = 0
    train_fail: int = 0
    diverge: int = 0
    train_done: int = 0
    lock_restart: int = 0
    mse: list = field(default_factory=lambda: [0] * PAIRS)
    snr: list = field(default_factory=lambda: [0] * PAIRS)
    raw: list = field(default_factory=lambda: [0] * PAIRS)
    res: list = field(default_factory=lambda: [0] * PAIRS)


class TrainRef:
    """Call step() once per cycle with that cycle's configuration and inputs.
    self.shown holds what the sequencer shows in the cycle about to be
    stepped. A run must begin with reset high."""

    def __init__(self, echo_taps):
        self.init_len = sec("INIT_BEATS") + echo_taps + sec("FLUSH_EXTRA")
        self.shown = Shown()
        self.restart_reasons = []
        # acq_retry and init_due of the cycle just stepped, which the sequencer drives straight
        # from its inputs
        self.retry_now = 0
        self.init_due = 0
        self._reset_state()
        self.reset_history = [True, True]
        self.mse_history = [[0] * PAIRS, [0] * PAIRS]

    def _reset_state(self):
        self.beats = 0
        # beats since the phase or the last acquisition retry began, for the gear
        self.gear_beats = 0
        self.lock_end = False
        self.phase_first = True
        self.phase_gear_len = 0
        self.first_after_reset = True
        self.deferred = False
        self.owe_fail = False
        self.owe_diverge = False
        self.prev_rate = None
        self.m_avg = [0] * PAIRS
        self.raw_avg = [0] * PAIRS
        self.res_avg = [0] * PAIRS
        self.run = [0] * PAIRS
        self.unlocked = 0
        self.samples = []          # t_p(j) not yet matched with r_p(j)
        self.landing = []          # (cycle, kind, values)
        self.landed_m = False
        self.cycle = 0

    # Monitors
    def _take(self, cfg, inp, state):
        if inp.ing_valid:
            self.samples.append(list(inp.ing))
        if inp.res_valid:
            sample = self.samples.pop(0) if self.samples else None
            if state == CANCEL:
                assert sample is not None, "residual without its sample"
                raw = [(2 * signed(t, TRIM_W)) ** 2 for t in sample]
                res = [signed(r, RES_W) ** 2 for r in inp.res]
                self.landing.append((self.cycle + CANCEL_LAND, "cancel", (raw, res)))
        if inp.slc_valid and state in (IDLE, EQUALIZE, TRACK):
            squares = [signed(e, ERR_W) ** 2 for e in inp.err]
            self.landing.append((self.cycle + MSE_LAND, "mse", squares))

    @staticmethod
    def _leaky(average, sample, shift):
        return leak(average, sample, shift)

    def _land(self, cfg, next_state):
        """Updates that land in the next cycle, with LEAK as it stands now."""
        due = [entry for entry in self.landing if entry[0] == self.cycle + 1]
        self.landing = [entry for entry in self.landing if entry[0] > self.cycle + 1]
        self.landed_m = False
        if next_state == INIT:
            self.m_avg = [0] * PAIRS
            self.raw_avg = [0] * PAIRS
            self.res_avg = [0] * PAIRS
            return
        for _, kind, values in due:
            if kind == "mse":
                self.m_avg = [self._leaky(a, x, cfg.mse_leak) for a, x in zip(self.m_avg, values)]
                self.landed_m = True
            else:
                raw, res = values
                self.raw_avg = [self._leaky(a, x, cfg.mse_leak) for a, x in zip(self.raw_avg, raw)]
                self.res_avg = [self._leaky(a, x, cfg.mse_leak) for a, x in zip(self.res_avg, res)]

    def _mse(self):
        return [mse_code(a) for a in self.m_avg]

    # Sequencer
    def _phase_len(self, cfg, state):
        if state == INIT:
            return self.init_len
        if state in (CANCEL, QUIET):
            return cfg.cancel_len
        return cfg.equalize_len

    def _divergence(self, cfg, state):
        """The run count of this cycle, kept for the decision that landed in it."""
        hit = False
        for p in range(PAIRS):
            if state != TRACK:
                self.run[p] = 0
            elif self.landed_m:
                if mse_code(self.m_avg[p]) > cfg.mse_div:
                    self.run[p] += 1
                    if self.run[p] >= max(cfg.div_count, 1):
                        hit = True
                else:
                    self.run[p] = 0
        return hit

    def _unlocked(self, cfg, inp, state):
        """The lock count of a slave in TRACK, true on the beat that reaches LOCK_LIMIT."""
        if state != TRACK or cfg.master:
            self.unlocked = 0
            return False
        if not inp.sample_valid:
            return False
        if inp.timing_lock:
            self.unlocked = 0
            return False
        hit = cfg.lock_limit != 0 and self.unlocked + 1 >= cfg.lock_limit
        self.unlocked = min(self.unlocked + 1, UNLOCKED_MAX)
        return hit

    def step(self, cfg, inp):
        shown = self.shown
        state = shown.state
        nxt = Shown()

        self.retry_now = 0
        self.init_due = 0
        if inp.reset:
            self._reset_state()
            self.prev_rate = cfg.rate
            nxt.snr = [0] * PAIRS
            self._advance(nxt, inp)
            return

        self._take(cfg, inp, state)
        diverged = self._divergence(cfg, state)
        unlocked = self._unlocked(cfg, inp, state)

        beat = bool(inp.sample_valid)
        timed = state in (INIT, CANCEL, QUIET, EQUALIZE)
        last = (beat and timed and not self.deferred and
                self.beats + 1 >= max(self._phase_len(cfg, state), 1))

        # Checks at the last beat, on the values held in this cycle
        cancel_ok = all(r * (1 << cfg.cancel_check) < a for r, a in zip(self.res_avg, self.raw_avg))
        equalize_ok = all(m < cfg.mse_eq for m in self._mse())
        fail = last and ((state == CANCEL and not cancel_ok) or
                         (state == EQUALIZE and not equalize_ok))
        diverge = state == TRACK and not self.deferred and (diverged or unlocked)
        rate = (cfg.rate != self.prev_rate and state != IDLE and not self.deferred)
        self.prev_rate = cfg.rate
        wanted = fail or diverge or rate or self.deferred
        deferred_before = self.deferred
        owe_fail = fail or self.owe_fail
        owe_diverge = diverge or self.owe_diverge

        # INIT comes without a command after this cycle, or a restart waits for the swap
        fire = wanted and not inp.swap_pending
        self.init_due = int(deferred_before or (self.first_after_reset and bool(cfg.auto_start)) or
                            (fire and bool(cfg.auto_retrain) and not inp.cmd_halt))

        entry = False
        next_state = state
        self.deferred = False
        if inp.cmd_halt:
            next_state, entry = IDLE, True
        elif inp.cmd_start:
            next_state, entry = INIT, True
        elif wanted and not inp.swap_pending:
            next_state, entry = (INIT if cfg.auto_retrain else IDLE), True
            nxt.retrain_req = 1
            self.restart_reasons.append((STATE_NAMES[state], "fail" if owe_fail else
                                         "diverge" if owe_diverge else "rate"))
        elif wanted:
            self.deferred = True
        elif self.first_after_reset and cfg.auto_start:
            next_state, entry = INIT, True
        elif last:
            entry = True
            if state == INIT:
                next_state = CANCEL if cfg.master else QUIET
            elif state == CANCEL:
                next_state = QUIET if cfg.master else EQUALIZE
            elif state == QUIET:
                next_state = EQUALIZE if cfg.master else CANCEL
            else:
                next_state = TRACK
                nxt.train_done = 1
        self.first_after_reset = False

        nxt.train_fail = int(owe_fail and entry)
        nxt.diverge = int(owe_diverge and entry)
        self.owe_fail = owe_fail and not entry
        self.owe_diverge = owe_diverge and not entry
        nxt.state = next_state
        nxt.init_busy = int(next_state == INIT)
        nxt.init_start = int(entry and next_state == INIT)

        # A slave's acquisition retry, taken only in EQUALIZE with no state change,
        # no restart wanted and no swap running
        retry = bool(inp.acq_retry_want and state == EQUALIZE and not entry and not wanted
                     and not inp.swap_pending)
        self.retry_now = int(retry)
        # the lock count reached its limit in this TRACK, until the first cycle after it
        self.lock_end = state == TRACK and (self.lock_end or (unlocked and not deferred_before))
        nxt.lock_restart = int(self.lock_end)

        # Phase beats and gear. L is the row's GEAR_LEN in the first cycle of
        # the phase, and gear g covers the beats L * (2^g - 1) up to L * (2^(g+1) - 1).
        if self.phase_first:
            row = {CANCEL: cfg.gear_len_0, EQUALIZE: cfg.gear_len_1, TRACK: cfg.gear_len_2}
            self.phase_gear_len = row.get(state, 0)
            self.phase_first = False
        if entry:
            self.beats = 0
            self.gear_beats = 0
            self.phase_first = True
            nxt.gear = 0
        elif retry:
            # the gears restart from the next beat, the phase length does not
            self.beats += int(beat)
            self.gear_beats = 0
            nxt.gear = 0
        elif beat:
            self.beats += 1
            self.gear_beats += 1
            nxt.gear = self._gear_of(self.gear_beats)
        else:
            nxt.gear = shown.gear

        self._land(cfg, next_state)
        self._advance(nxt, inp)

    def _gear_of(self, b):
        length = self.phase_gear_len
        gear = 0
        if length == 0:
            return 0
        while gear < GEARS - 1 and b >= length * ((1 << (gear + 1)) - 1):
            gear += 1
        return gear

    def _advance(self, nxt, inp):
        nxt.mse = self._mse()
        nxt.raw = list(self.raw_avg)
        nxt.res = list(self.res_avg)

        # SNR of the MSE shown SNR_LAG - 1 cycles before the current one
        self.reset_history = (self.reset_history + [bool(inp.reset)])[-SNR_LAG:]
        self.mse_history = (self.mse_history + [list(self.shown.mse)])[-SNR_LAG:]
        if self.reset_history[-1]:
            nxt.snr = [0] * PAIRS
        elif self.reset_history[-2]:
            nxt.snr = [SNR_MAX] * PAIRS
        else:
            nxt.snr = [snr_of(m) for m in self.mse_history[-2]]
        self.shown = nxt
        self.cycle += 1
