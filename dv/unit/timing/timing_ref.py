"""Cycle reference of the timing loop, from the specification section
Timing recovery."""

import sys
from dataclasses import dataclass
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from params import sec  # noqa: E402

PAIRS = sec("PAIRS")
DEC_W = sec("DEC_W")
SOFT_W = sec("SOFT_W")
PHASE_W = sec("PHASE_W")
ACC_W = sec("TIMING_ACC_W")
INT_W = sec("TIMING_INT_W")
GAIN = sec("TIMING_GAIN_SHIFT")
LEAK = sec("TIMING_LOCK_LEAK")
WAIT = sec("TIMING_LOCK_WAIT")
GATE = sec("TIMING_GATE")
FREQ_LIMIT = sec("TIMING_LOCK_FREQ")
CLOSED_RUN = sec("TIMING_CLOSED_RUN")
UPDATE = sec("TIMING_UPDATE")
PAIRS_READ = sec("TIMING_PAIRS_READ")
LAT = sec("LAT_CYCLES")
EQUALIZE = sec("ST_EQUALIZE")
TRACK = sec("ST_TRACK")
IDLE = sec("ST_IDLE")
INIT = sec("ST_INIT")
MSE_W = sec("MSE_W")
TRIES_MAX = (1 << sec("ACQ_LIMIT_W")) - 1
RETRIES_MAX = (1 << sec("ACQ_RETRIES_W")) - 1

ACC_MOD = 1 << ACC_W
FRAC_W = ACC_W - PHASE_W
INT_MAX = (1 << (INT_W - 1)) - 1
INT_MIN = -(1 << (INT_W - 1))

# cycles from the m_decision beat (T0(n + 8) + 12) to the pair read, the
# KP_SHIFT read and the update cycle U
PAIRS_DELAY = PAIRS_READ - LAT
KP_DELAY = UPDATE - 1 - LAT
U_DELAY = UPDATE - LAT

# cycles from the slicing cycle T0(n + 8) + 10, whose state picks PAM2, to U
SLICE_DELAY = UPDATE - 10


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def scale_round(value, shift):
    """round(value * 2^(GAIN - shift)), half up, mod 2^ACC_W."""
    if shift <= GAIN:
        return (value << (GAIN - shift)) % ACC_MOD
    down = shift - GAIN
    return ((value + (1 << (down - 1))) >> down) % ACC_MOD


def z_width(thp):
    return sec("TIMING_THP_Z_W") if thp else sec("TIMING_Z_W")


def level_width(thp):
    return sec("UNFOLD_W") if thp else sec("LEVEL_W")


@dataclass
class Inputs:
    """What the unit sees in one cycle."""
    reset: int = 0
    master: int = 0
    pairs: int = 0xF
    kp: int = 8
    ki: int = 16
    code: int = 0
    window: int = 0x100
    state: int = 0
    slc_valid: int = 0
    decision: int = 0    # the 80-bit m_decision word
    level: int = 0       # dec_level, PAIRS x level_width
    gear: int = 0
    gain_gears: int = 0  # GEAR_LEN_1.GAIN_GEARS
    lock_mse: int = 0    # LOCK_MSE.THRESH
    mse: int = 0         # MSE_p of every pair, PAIRS x MSE_W
    acq_limit: int = 0   # ACQ_TRY.LIMIT
    retry_block: int = 1  # the sequencer holds a wanted retry back
    lock_restart: int = 0  # the TRACK before ended by the lock count


@dataclass
class Outputs:
    phase_code: int
    lock: int
    lost: int
    ovf: int
    settled: int
    retry_want: int = 0
    retries: int = 0


class UndefinedDetector(Exception):
    """The loop took the first beat after reset, whose z is undefined."""


class TimingRef:
    def __init__(self, thp=0, hold_live=1):
        self.thp = thp
        self.hold_live = hold_live    # FFE_HOLD.ENABLE and SOURCE, fixed for a run
        self.z_w = z_width(thp)
        self.level_w = level_width(thp)
        self.previous_level = None    # dec_level of the cycle before
        self.history = None           # (d, w) per pair of the previous beat
        self.beats = []               # decisions in flight: dict per beat
        self.cycle = 0
        self.states = [None] * SLICE_DELAY    # train_state of the last cycles
        self.clear_all()
        self.phase = 0
        self.retries = 0
        self.stats = {"taken": 0, "closed": 0, "closed_track": 0, "lock_rise": 0, "lost": 0,
                      "ovf": 0, "wrap": 0, "master_load": 0, "undefined": 0, "slewing": 0,
                      "outside": 0, "settled": 0, "sliced_before": 0, "settling": 0,
                      "mse_held": 0, "mse_restart": 0, "half_move": 0, "gain_closed": 0,
                      "shut_locked": 0, "acquired": 0, "retry_move": 0, "retry_deadline": 0,
                      "retry_held": 0, "lock_move": 0, "retries_full": 0}

    def clear_all(self):
        self.integrator = 0
        self.term = 0
        self.average = 0
        self.count = 0
        self.lock = 0
        self.lost = 0
        self.ovf = 0
        self.open_count = 0
        self.shut_run = 0
        self.settled = 0
        self.move = 0
        self.tries = 0

    def outputs(self):
        return Outputs(self.phase >> FRAC_W, self.lock, self.lost, self.ovf, self.settled, 0, self.retries)

    # Detector
    def _beat_terms(self, inputs, level):
        """Per pair (term, eye open on both beats), or None for the first beat,
        and per pair whether the beat's own distance closes the eye."""
        terms = []
        current = []
        closed = []
        for p in range(PAIRS):
            field = (inputs.decision >> (DEC_W * p)) & ((1 << DEC_W) - 1)
            soft = signed(field, SOFT_W)
            index = field >> SOFT_W
            level_a = 2 * index - 15
            d = soft - 256 * level_a
            w = signed(level >> (self.level_w * p), self.level_w)
            current.append((d, w))
            closed.append(abs(d) >= GATE)
            if self.history is not None:
                d_before, w_before = self.history[p]
                terms.append((d * w_before - d_before * w, abs(d) < GATE and abs(d_before) < GATE))
        self.history = current
        return (terms if len(terms) == PAIRS else None), closed

    def step(self, inputs):
        """Outputs of this cycle, then the registers at its end."""
        out = self.outputs()
        level_now = self.previous_level
        self.previous_level = inputs.level

        sliced = self.states[0]
        state_before = self.states[-1]
        self.states = self.states[1:] + [None if inputs.reset else inputs.state]
        if inputs.reset:
            self.phase = 0
            self.retries = 0
            self.clear_all()
            self.history = None
            self.beats = []
            self.cycle += 1
            return out

        # Pipeline reads of this cycle
        for beat in self.beats:
            age = self.cycle - beat["cycle"]
            if age == PAIRS_DELAY and beat["terms"] is None:
                # Without a term the eye is still closed by the beat's own distance
                beat["open"] = not any(c for p, c in enumerate(beat["closed"]) if (inputs.pairs >> p) & 1)
            elif age == PAIRS_DELAY:
                chosen = [term for p, term in enumerate(beat["terms"]) if (inputs.pairs >> p) & 1]
                beat["z"] = sum(t for t, _ in chosen)
                beat["open"] = all(is_open for _, is_open in chosen)
                assert -(1 << (self.z_w - 1)) <= beat["z"] < (1 << (self.z_w - 1))
            if age == KP_DELAY:
                beat["prop"] = None if beat["z"] is None else scale_round(beat["z"], inputs.kp)
        if inputs.slc_valid:
            terms, closed = self._beat_terms(inputs, level_now if level_now is not None else 0)
            self.beats.append({"cycle": self.cycle, "terms": terms, "closed": closed, "z": None,
                               "open": True, "prop": None})
        arriving = [b for b in self.beats if self.cycle - b["cycle"] == U_DELAY]
        self.beats = [b for b in self.beats if self.cycle - b["cycle"] < U_DELAY]

        run = not inputs.master and inputs.state in (EQUALIZE, TRACK)
        # A closed eye is not taken in EQUALIZE, and restarts the lock wait in both states
        # In EQUALIZE a decision sliced on PAM16, before the state came, is closed,
        # and so is every decision in the gain gears
        gain_gear = inputs.state == EQUALIZE and inputs.gear < inputs.gain_gears
        shut = run and bool(arriving) and (not arriving[0]["open"] or (
            inputs.state == EQUALIZE and sliced != EQUALIZE) or gain_gear)
        # In TRACK a closed eye counts only once it ends a run of CLOSED_RUN
        run_long = self.shut_run == CLOSED_RUN - 1
        closed = shut and (inputs.state != TRACK or run_long)
        self.stats["shut_locked"] += int(shut and not closed and self.lock)
        gated = inputs.state == EQUALIZE and closed
        judge = run and bool(arriving) and not gated
        # In EQUALIZE a live hold keeps the phase for WAIT open eyes in a row, but not S and C
        full = self.open_count == WAIT
        take = judge and (inputs.state != EQUALIZE or not self.hold_live or self.settled or full)
        self.stats["settling"] += int(judge and not take)
        self.stats["closed"] += int(run and gated)
        self.stats["closed_track"] += int(closed and not gated)
        self.stats["sliced_before"] += int(run and gated and arriving[0]["open"] and sliced != EQUALIZE)
        self.stats["gain_closed"] += int(run and gain_gear and bool(arriving) and arriving[0]["open"]
                                         and sliced == EQUALIZE)

        # Lock, judged on the registers of this cycle
        high = 2 * inputs.window if self.lock else inputs.window
        level_avg = self.average >> LEAK
        inside = -high < level_avg < high
        steady = -FREQ_LIMIT < signed(self.term, ACC_W) < FREQ_LIMIT
        small_error = all((inputs.mse >> (MSE_W * p)) & ((1 << MSE_W) - 1) < inputs.lock_mse
                          for p in range(PAIRS) if (inputs.pairs >> p) & 1)
        lock_next = int(run and self.count == WAIT and inside and steady and small_error)
        lost_next = int(self.lock and run and not lock_next)
        self.stats["slewing"] += int(run and self.count == WAIT and inside and not steady)
        self.stats["mse_held"] += int(run and self.count == WAIT and inside and steady and not small_error)

        # Acquisition retry, judged on the registers of this cycle
        attempt = run and inputs.state == EQUALIZE
        moved_half = abs(self.move) >= ACC_MOD // 2
        deadline = inputs.acq_limit != 0 and self.tries >= inputs.acq_limit and not self.settled
        want = int(attempt and (moved_half or deadline))
        out.retry_want = want
        retry = want and not inputs.retry_block
        self.stats["retry_move"] += int(retry and moved_half)
        self.stats["retry_deadline"] += int(retry and deadline and not moved_half)
        self.stats["retry_held"] += int(want and not retry)

        phase = self.phase
        integrator, term, average, count, ovf = self.integrator, self.term, self.average, self.count, 0
        open_count, shut_run = self.open_count, self.shut_run
        if not run:
            integrator = term = average = count = open_count = shut_run = 0
        elif judge:
            beat = arriving[0]
            if beat["z"] is None:
                self.stats["undefined"] += 1
                raise UndefinedDetector(f"cycle {self.cycle}: the loop took an undefined z")
            z = beat["z"]
            # a decision held by the settling still turns the integrator, without the proportional step
            proportional = beat["prop"] if take else 0
            phase = (self.phase + proportional + self.term) % ACC_MOD
            term = scale_round(self.integrator, inputs.ki)
            total = self.integrator + z
            integrator = min(max(total, INT_MIN), INT_MAX)
            ovf = int(integrator != total)
            self.stats["taken" if take else "acquired"] += 1
            if abs((phase >> FRAC_W) - (self.phase >> FRAC_W)) > (1 << (PHASE_W - 1)):
                self.stats["wrap"] += 1
            average = self.average + z - (self.average >> LEAK)
            count = min(self.count + 1, WAIT) if inside else 0
            self.stats["outside"] += int(not inside)
        if closed:
            count = 0
        if run and not small_error:
            self.stats["mse_restart"] += int(count > 0)
            count = 0
        if run and arriving:
            open_count = 0 if closed else min(self.open_count + 1, WAIT)
            shut_run = min(self.shut_run + 1, CLOSED_RUN - 1) if shut else 0
        settled = int(run and (self.settled or take or full))
        self.stats["settled"] += int(settled and not self.settled)

        # M sums the proportional steps of the attempt as signed numbers, A its decisions
        move, tries = self.move, self.tries
        if attempt:
            if judge and take:
                move = min(max(move + signed(arriving[0]["prop"], ACC_W), -ACC_MOD), ACC_MOD)
            if arriving:
                tries = min(tries + 1, TRIES_MAX)
        else:
            move = tries = 0

        if not inputs.master and inputs.state in (INIT, IDLE) and (state_before == EQUALIZE or inputs.lock_restart):
            # a slave whose EQUALIZE ended in a restart, or whose TRACK ended by the lock count,
            # moves by half a symbol
            phase = (phase + ACC_MOD // 2) % ACC_MOD
            self.stats["half_move"] += 1
            self.stats["lock_move"] += int(state_before != EQUALIZE)
        if retry:
            # half a symbol from where the proportional steps would have left the phase
            phase = (self.phase - self.move + ACC_MOD // 2) % ACC_MOD
            integrator = term = average = count = open_count = ovf = settled = 0
            lock_next = lost_next = 0
            move = tries = 0
            self.retries = min(self.retries + 1, RETRIES_MAX)
            self.stats["retries_full"] += int(self.retries == RETRIES_MAX)
        if inputs.state == INIT:
            self.retries = 0
        self.move, self.tries = move, tries
        if inputs.master:
            phase = inputs.code << FRAC_W
            self.stats["master_load"] += 1

        self.stats["lock_rise"] += int(lock_next and not self.lock)
        self.stats["lost"] += lost_next
        self.stats["ovf"] += ovf
        self.phase, self.integrator, self.term = phase, integrator, term
        self.average, self.count, self.ovf = average, count, ovf
        self.lock, self.lost = lock_next, lost_next
        self.open_count, self.shut_run, self.settled = open_count, shut_run, settled
        self.cycle += 1
        return out
